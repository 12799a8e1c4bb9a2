// Capture ring reader checker
module bdg_cap_reader_chk #(
    parameter int FIFO_DEPTH = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count,
    input logic                            stage_valid,
    input logic                            pop,
    input logic                            request_valid,
    input logic                            ram_request,
    input logic                            ram_grant,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic                            stop
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Item FIFO and RAM port
  a_fifo_overflow :
  assert property (int'(fifo_count) + int'(stage_valid) + int'(request_valid) <= FIFO_DEPTH)
  else $error("cap reader: item FIFO overflow");
  a_fifo_underflow :
  assert property (pop |-> fifo_count != '0)
  else $error("cap reader: item FIFO underflow");
  a_grant_request :
  assert property (ram_grant |-> ram_request)
  else $error("cap reader: grant without request");
  a_request_held :
  assert property (ram_request && !ram_grant && !stop |=> ram_request)
  else $error("cap reader: request withdrawn before grant");
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid)
  else $error("cap reader: output dropped before ready");

endmodule
