module bdg_fe
  import bdg_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        s_axis_iq_tvalid,
    output logic        s_axis_iq_tready,
    input  logic [31:0] s_axis_iq_tdata,
    bdg_fe_ctl_if.fe    ctl,
    bdg_win_if.src      win
);
  // Placeholder until the unit lands
  assign s_axis_iq_tready = rst_n;
  assign win.valid = 1'b0;
  assign win.sample = '0;
  assign win.sow = 1'b0;
  assign win.in_win = 1'b0;
  assign win.burst_id = '0;
  assign win.eow = 1'b0;
  assign win.cut = 1'b0;
endmodule
