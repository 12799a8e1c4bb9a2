module bdg_out
  import bdg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    bdg_tok_if.dst    tok,
    bdg_bank_if.owner bank,
    bdg_free_if.src   release_bank,
    bdg_rec_if.src    rec,
    bdg_cfg_if.unit   cfg,
    bdg_evt_if.out    evt
);
  // Placeholder until the unit lands
  assign tok.ready = 1'b0;
  assign bank.rd_en = 1'b0;
  assign bank.rd_addr = '0;
  assign bank.wr_en = 1'b0;
  assign bank.wr_addr = '0;
  assign bank.wr_data = '0;
  assign release_bank.valid = 1'b0;
  assign release_bank.bank = '0;
  assign rec.valid = 1'b0;
  assign rec.data = '0;
  assign rec.ring = RING_FRAME;
  assign rec.first = 1'b0;
  assign rec.last = 1'b0;
  assign rec.beats = '0;
  assign evt.frame = 1'b0;
  assign evt.frame_crc_fail = 1'b0;
  assign evt.frame_parity_fail = 1'b0;
  assign evt.status = 1'b0;
  assign evt.status_page = 1'b0;
endmodule
