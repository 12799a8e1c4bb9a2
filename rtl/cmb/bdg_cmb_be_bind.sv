// Checker bind for the combiner's back end
bind bdg_cmb_be bdg_cmb_be_chk #(
    .LATENCY(CMB_BE_LATENCY)
) u_cmb_be_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .win_a_valid (win_a.valid),
    .win_b_valid (win_b.valid),
    .win_a_in_win(win_a.in_win),
    .win_a_eow   (win_a.eow),
    .win_a_sample(win_a.sample),
    .win_b_sample(win_b.sample),
    .win_valid   (win.valid),
    .win_in_win  (win.in_win),
    .win_eow     (win.eow),
    .win_sample  (win.sample),
    .select      (select1),
    .sub_valid   (sub_valid),
    .sub_busy    (sub_busy),
    .window_end  (window_end),
    .rec_valid   (rec.valid),
    .update      (loop.update)
);
