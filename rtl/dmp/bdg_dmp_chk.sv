// Demapper handshake and invariant checks
module bdg_dmp_chk
  import bdg_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              in_valid,
    input logic                              in_ready,
    input logic                              in_desc_valid,
    input logic                              in_desc_ready,
    input logic                              out_valid,
    input logic                              out_ready,
    input logic      [            LLR_W-1:0] out_data,
    input logic                              out_desc_valid,
    input logic                              out_desc_ready,
    input bdg_desc_t                         out_desc,
    input logic                              hdr_valid,
    input logic                              hdr_ready,
    input logic                              hdr_abort,
    input logic      [PAYLOAD_SYMBOLS_W-1:0] hdr_payload_symbols,
    input logic                              done_valid,
    input logic                              done_ready,
    input logic      [       BURST_ID_W-1:0] done_burst_id,
    input logic                              req_valid,
    input logic                              req_ready,
    input logic      [    MODCOD_ADDR_W-1:0] req_addr,
    input logic                              llr_pipe_empty,
    input logic                              snap_pending,
    input logic                              snap_arrive
);

  // Held until accepted, payload stable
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
  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid && !hdr_ready |=> hdr_valid && $stable(
      hdr_abort
  ) && $stable(
      hdr_payload_symbols
  ));
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && !done_ready |=> done_valid && $stable(
      done_burst_id
  ));
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ));

  // Nothing offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !in_ready && !in_desc_ready && !out_valid && !out_desc_valid && !hdr_valid
        && !done_valid && !req_valid);

  // END never overtakes LLRs, and data never arrives with a descriptor
  a_end_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && out_desc.kind == DESC_END |-> llr_pipe_empty && !out_valid);
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(in_valid && in_ready && in_desc_valid && in_desc_ready));

  // A PM burst never reaches the LLR unit with a QPSK entry
  a_pm_start_bpsk :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && out_desc.kind == DESC_START && !out_desc.skip
        && out_desc.prof.carrier.mode == CARRIER_PM |-> !out_desc.modcod.qpsk);
  a_pm_qpsk_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && out_desc.flags.pm_qpsk |->
        out_desc.kind == DESC_END && out_desc.prof.carrier.mode == CARRIER_PM
        && !out_desc.flags.empty_entry);

  // LLRs per burst: C x n_tx, or fewer when END came early
  localparam int LLR_COUNT_W = 32;
  logic [LLR_COUNT_W-1:0] llr_count;
  logic [LLR_COUNT_W-1:0] llr_total;
  logic [LLR_COUNT_W-1:0] start_total;
  always_comb begin
    start_total = LLR_COUNT_W'(out_desc.modcod.codewords) * LLR_COUNT_W'(LANES)
        * LLR_COUNT_W'(out_desc.modcod.lift_m)
        * (LLR_COUNT_W'(out_desc.modcod.cols) - LLR_COUNT_W'($countones(out_desc.modcod.punct_mask))
        );
    if (out_desc.skip) start_total = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_count <= '0;
      llr_total <= '0;
    end else if (out_desc_valid && out_desc_ready && out_desc.kind == DESC_START) begin
      llr_count <= '0;
      llr_total <= start_total;
    end else if (out_valid && out_ready) begin
      llr_count <= llr_count + LLR_COUNT_W'(1);
    end
  end

  a_llr_excess :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> llr_count < llr_total);
  a_llr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && out_desc.kind == DESC_END && !out_desc.flags.truncated |->
        llr_count == llr_total);

  // One block snapshot at a time
  a_snapshot_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_arrive && snap_pending));

endmodule
