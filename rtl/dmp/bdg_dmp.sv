module bdg_dmp
  import bdg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    bdg_link_if.dst   in_link,
    bdg_link_if.src   out_link,
    bdg_hdr_if.dmp    hdr,
    bdg_done_if.dmp   done,
    bdg_mem_if.master modcod_rd,
    bdg_cfg_if.unit   cfg
);
  // Placeholder until the unit lands
  assign in_link.ready = 1'b0;
  assign in_link.desc_ready = 1'b0;
  assign out_link.valid = 1'b0;
  assign out_link.data = '0;
  assign out_link.burst_id = '0;
  assign out_link.desc_valid = 1'b0;
  assign out_link.desc = '0;
  assign hdr.valid = 1'b0;
  assign hdr.burst_id = '0;
  assign hdr.abort_burst = 1'b0;
  assign hdr.qpsk = 1'b0;
  assign hdr.codewords = '0;
  assign hdr.payload_symbols = '0;
  assign done.valid = 1'b0;
  assign done.burst_id = '0;
  assign modcod_rd.req_valid = 1'b0;
  assign modcod_rd.req_write = 1'b0;
  assign modcod_rd.req_addr = '0;
  assign modcod_rd.req_wdata = '0;
endmodule
