// Trace binding for the timing unit
bind bdg_tim bdg_tim_trace u_tim_trace (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_fire      (data_fire),
    .in_desc_fire (desc_fire),
    .out_fire     (fifo_pop),
    .out_data     (fifo[fifo_rd]),
    .out_desc_fire(out_link.desc_valid && out_link.desc_ready),
    .out_desc     (out_link.desc),
    .ontime_valid (ontime_valid),
    .ontime_i     (ontime_i),
    .ontime_q     (ontime_q),
    .mid_valid    (mid_valid),
    .mid_i        (mid_i),
    .mid_q        (mid_q),
    .error_valid  (g6_valid),
    .error_ki     (g6_ki),
    .error_kp     (g6_kp),
    .period_take  (period_take),
    .period       (period)
);

bind bdg_tim_farrow bdg_tim_farrow_trace u_farrow_trace (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_i    (out_i),
    .out_q    (out_q)
);
