// Checker bind for the front end
bind bdg_fe bdg_fe_chk u_fe_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_iq_tready(s_axis_iq_tready),
    .win_valid       (win.valid),
    .win_sow         (win.sow),
    .win_in_win      (win.in_win),
    .win_eow         (win.eow),
    .mixed_valid     (mixed_valid),
    .mixed_first     (mixed_first),
    .cic_valid       (cic_valid),
    .cic_first       (cic_first),
    .fir_valid       (fir_valid),
    .fir_first       (fir_first),
    .half_valid      (half_valid),
    .half_first      (half_first)
);
