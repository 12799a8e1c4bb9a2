// Carrier loop handshake and invariant checks
module bdg_pll_chk
  import bdg_pkg::*;
#(
    parameter int QUEUE_DEPTH = 16,
    parameter int FIFO_DEPTH  = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_valid,
    input logic                                in_ready,
    input logic                                in_desc_valid,
    input logic                                in_desc_ready,
    input logic                                out_valid,
    input logic                                out_ready,
    input bdg_symbol_t                         out_data,
    input logic                                out_desc_valid,
    input logic                                out_desc_ready,
    input bdg_desc_t                           out_desc,
    input logic                                hdr_valid,
    input logic                                hdr_ready,
    input logic        [       BURST_ID_W-1:0] hdr_burst_id,
    input logic        [       BURST_ID_W-1:0] burst_id,
    input logic        [$clog2(QUEUE_DEPTH):0] queue_count,
    input logic        [ $clog2(FIFO_DEPTH):0] fifo_count,
    input logic                                fifo_push,
    input logic                                fifo_pop
);

  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1;

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_out_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && !out_desc_ready |=> out_desc_valid && $stable(
      out_desc
  ));
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !in_ready && !in_desc_ready && !out_valid && !out_desc_valid && !hdr_ready);
  a_hdr_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid && hdr_ready |-> hdr_burst_id == burst_id);
  a_end_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && out_desc.kind == DESC_END |-> !out_valid);
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(in_valid && in_ready && in_desc_valid && in_desc_ready));

  // Error queue holds at most the loop delay plus the symbols in flight
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fifo_push && !fifo_pop && fifo_count == FIFO_COUNT_W'(FIFO_DEPTH)));
  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_pop && fifo_count == '0));

endmodule
