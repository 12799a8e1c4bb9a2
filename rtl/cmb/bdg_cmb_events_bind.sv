// Checker bind for the window event delay
bind bdg_cmb_events bdg_cmb_events_chk u_cmb_events_chk (
    .clk      (clk),
    .rx_rst_n (rx_rst_n),
    .start_in (ctl_in.start),
    .start_out(ctl_out.start)
);
