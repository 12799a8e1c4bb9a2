module bdg_tim
  import bdg_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    bdg_link_if.dst in_link,
    bdg_link_if.src out_link,

    bdg_cfg_if.unit cfg
);
  // Placeholder until the unit lands
  assign in_link.ready = 1'b0;
  assign in_link.desc_ready = 1'b0;
  assign out_link.valid = 1'b0;
  assign out_link.data = '0;
  assign out_link.burst_id = '0;
  assign out_link.desc_valid = 1'b0;
  assign out_link.desc = '0;

endmodule
