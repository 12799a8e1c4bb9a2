// Cover points of the test plan seen at the demapper's modcod table port

covergroup bdg_dmp_cg with function sample (int index, bit empty);
  header_index: coverpoint index {bins first = {0}; bins last = {63};}
  empty_entry: coverpoint empty {bins yes = {1};}
endgroup

module bdg_dmp_cover
  import bdg_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            req_valid,
    input logic                            req_ready,
    input logic        [MODCOD_ADDR_W-1:0] req_addr,
    input logic                            rsp_valid,
    input bdg_modcod_t                     rsp_entry
);

  bdg_dmp_cg dmp_cov = new();

  always_ff @(posedge clk)
    if (rst_n && ((req_valid && req_ready) || rsp_valid))
      dmp_cov.sample((req_valid && req_ready) ? int'(req_addr[MODCOD_IDX_W-1:0]) : -1,
                     rsp_valid && !rsp_entry.valid);

endmodule

bind tb_dmp bdg_dmp_cover cover_ports (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(modcod_rd.req_valid),
    .req_ready(modcod_rd.req_ready),
    .req_addr (modcod_rd.req_addr),
    .rsp_valid(modcod_rd.rsp_valid),
    .rsp_entry(modcod_rd.rsp_rdata)
);
