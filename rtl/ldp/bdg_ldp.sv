module bdg_ldp
  import bdg_pkg::*;
#(
    parameter int MAX_Z = 1024,
    parameter int MAX_ROWS = 24,
    parameter int MAX_COLS = 48,
    parameter int CODE_TABLE_DEPTH = 2048
) (
    input logic       clk,
    input logic       rst_n,
    bdg_tok_if.dst    in_tok,
    bdg_tok_if.src    out_tok,
    bdg_bank_if.owner bank,
    bdg_free_if.src   release_bank,
    bdg_mem_if.slave  code_wr,
    bdg_cfg_if.unit   cfg
);
  // Placeholder until the unit lands
  assign in_tok.ready = 1'b0;
  assign out_tok.valid = 1'b0;
  assign out_tok.kind = TOK_START;
  assign out_tok.desc = '0;
  assign out_tok.cw = '0;
  assign bank.rd_en = 1'b0;
  assign bank.rd_addr = '0;
  assign bank.wr_en = 1'b0;
  assign bank.wr_addr = '0;
  assign bank.wr_data = '0;
  assign release_bank.valid = 1'b0;
  assign release_bank.bank = '0;
  assign code_wr.req_ready = 1'b0;
  assign code_wr.rsp_valid = 1'b0;
  assign code_wr.rsp_rdata = '0;
endmodule
