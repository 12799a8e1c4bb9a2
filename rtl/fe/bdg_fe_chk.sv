// Front-end checker
module bdg_fe_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axis_iq_tready,
    input logic win_valid,
    input logic win_sow,
    input logic win_in_win,
    input logic win_eow,
    input logic mixed_valid,
    input logic mixed_first,
    input logic cic_valid,
    input logic cic_first,
    input logic fir_valid,
    input logic fir_first,
    input logic half_valid,
    input logic half_first
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Ready and window markers
  a_ready :
  assert property (rst_n |-> s_axis_iq_tready)
  else $error("fe: input not ready out of reset");
  a_sow_sample :
  assert property (win_sow |-> win_valid && win_in_win)
  else $error("fe: sow without a window sample");
  a_eow_apart :
  assert property (win_valid && win_in_win && !win_sow |-> !win_eow)
  else $error("fe: eow together with a sample of the same window");
  a_mixed_first :
  assert property (mixed_first |-> mixed_valid)
  else $error("fe: mixer first marker without a sample");
  a_cic_first :
  assert property (cic_first |-> cic_valid)
  else $error("fe: CIC first marker without a sample");
  a_fir_first :
  assert property (fir_first |-> fir_valid)
  else $error("fe: FIR first marker without a sample");
  a_half_first :
  assert property (half_first |-> half_valid)
  else $error("fe: halfband first marker without a sample");

endmodule
