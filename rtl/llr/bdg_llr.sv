module bdg_llr
  import bdg_pkg::*;
#(
    parameter int MAX_Z = 1024,
    parameter int MAX_COLS = 48
) (
    input logic     clk,
    input logic     rst_n,
    bdg_link_if.dst in_link,
    bdg_tok_if.src  dec_tok,
    bdg_bank_if.bank ldp_bank,
    bdg_bank_if.bank out_bank,
    bdg_free_if.dst ldp_release,
    bdg_free_if.dst out_release
);
  // Placeholder until the unit lands
  assign in_link.ready = 1'b0;
  assign in_link.desc_ready = 1'b0;
  assign dec_tok.valid = 1'b0;
  assign dec_tok.kind = TOK_START;
  assign dec_tok.desc = '0;
  assign dec_tok.cw = '0;
  assign ldp_bank.rd_data = '0;
  assign out_bank.rd_data = '0;
  assign ldp_release.ready = 1'b0;
  assign out_release.ready = 1'b0;
endmodule
