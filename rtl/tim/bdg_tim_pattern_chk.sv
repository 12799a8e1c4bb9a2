// Timing detector pattern checks
module bdg_tim_pattern_chk
  import bdg_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 pm,
    input logic                 in_pre,
    input logic [SC_CYCLES_W:0] phase,
    input logic [SC_CYCLES_W:0] last_phase,
    input logic                 first,
    input logic                 gate
);

  // The first output has no predecessor
  a_first_unused :
  assert property (@(posedge clk) disable iff (!rst_n || clear) first |-> !gate);

  // Every chip boundary inside a PM symbol is a sign change
  a_pm_inside_symbol :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pm && in_pre && phase != '0 |-> gate);
  a_pm_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pm |-> phase <= last_phase);

  // PSK steps the preamble once per output
  a_psk_no_phase :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !pm |-> phase == '0);

endmodule
