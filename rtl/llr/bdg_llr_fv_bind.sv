// Binding of the bank ownership checker
bind bdg_llr bdg_llr_fv_chk u_fv_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (u_banks.state),
    .fill_ptr     (u_banks.fill_ptr),
    .fill_wr_en   (fill_wr_en),
    .ram_rd_en    (u_banks.ram_rd_en),
    .ram_wr_en    (u_banks.ram_wr_en),
    .ldp_rd_en    (ldp_bank.rd_en),
    .ldp_wr_en    (ldp_bank.wr_en),
    .out_rd_en    (out_bank.rd_en),
    .out_wr_en    (out_bank.wr_en),
    .tok_valid    (dec_tok.valid),
    .tok_ready    (dec_tok.ready),
    .tok_kind     (dec_tok.kind),
    .tok_cw       (dec_tok.cw),
    .ldp_rel_valid(ldp_release.valid),
    .ldp_rel_ready(ldp_release.ready),
    .ldp_rel_bank (ldp_release.bank),
    .out_rel_valid(out_release.valid),
    .out_rel_ready(out_release.ready),
    .out_rel_bank (out_release.bank)
);
