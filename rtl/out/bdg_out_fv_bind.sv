// Binding of the record order checker
bind bdg_out bdg_out_fv_chk u_fv_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .tok_valid(tok.valid),
    .tok_ready(tok.ready),
    .tok_kind (tok.kind),
    .tok_desc (tok.desc),
    .tok_cw   (tok.cw),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_data (rec.data),
    .rec_ring (rec.ring),
    .rec_first(rec.first),
    .rec_last (rec.last),
    .rec_beats(rec.beats)
);
