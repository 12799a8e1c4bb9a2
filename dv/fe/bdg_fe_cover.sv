// Cover points of the test plan seen at the front end's control port

covergroup bdg_fe_cg with function sample (int ratio);
  cic_ratio: coverpoint ratio {bins one = {1}; bins largest = {2048};}
endgroup

module bdg_fe_cover
  import bdg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [11:0] cic_ratio
);

  bdg_fe_cg fe_cov = new();

  always_ff @(posedge clk) if (rst_n && start) fe_cov.sample(int'(cic_ratio));

endmodule

bind tb_fe bdg_fe_cover cover_ports (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (ctl.start),
    .cic_ratio(ctl.prof.cic_ratio)
);
