// Checker binding for the output unit
bind bdg_out bdg_out_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .CMB_DEPTH (CMB_DEPTH)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tok_valid      (tok.valid),
    .tok_ready      (tok.ready),
    .tok_kind       (tok.kind),
    .tok_cw         (tok.cw),
    .rd_en          (bank.rd_en),
    .release_valid  (release_bank.valid),
    .release_ready  (release_bank.ready),
    .release_bank   (release_bank.bank),
    .rec_valid      (rec.valid),
    .rec_ready      (rec.ready),
    .rec_data       (rec.data),
    .rec_ring       (rec.ring),
    .rec_first      (rec.first),
    .rec_last       (rec.last),
    .rec_beats      (rec.beats),
    .fifo_count     (fifo_count),
    .committed      (committed),
    .fifo_push      (fifo_push),
    .report_push    (cmb_rec.valid),
    .report_stored  (report_stored),
    .report_valid   (report_valid),
    .report_pop     (report_pop),
    .report_burst_id(report_burst_id),
    .status_burst_id(status_rec.id.burst_id)
);
