// Checker bindings for the timing unit
bind bdg_tim bdg_tim_chk u_tim_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_link.valid),
    .in_ready      (in_link.ready),
    .in_desc_valid (in_link.desc_valid),
    .in_desc_ready (in_link.desc_ready),
    .out_valid     (out_link.valid),
    .out_ready     (out_link.ready),
    .out_data      (fifo[fifo_rd]),
    .out_desc_valid(out_link.desc_valid),
    .out_desc_ready(out_link.desc_ready),
    .out_desc      (out_link.desc),
    .fifo_count    (fifo_count),
    .queue_count   (queue_count),
    .period_count  (period_count),
    .ontime_fire   (fire_ontime),
    .ontime_due    (ontime_due),
    .ontime_valid  (ontime_valid),
    .mid_wait      (mid_wait),
    .mid_fire      (fire_mid),
    .mid_due       (mid_due),
    .burst_idle    (state == IDLE),
    .burst_start   (state == START_OUT),
    .error_valid   (g6_valid),
    .head_valid    (head_valid),
    .periods_made  (periods_made),
    .integrator    (integrator),
    .gain_valid    (g4_valid),
    .gain_current  (ki_mant == ki_gain.mant && kp_mant == kp_gain.mant)
);

bind bdg_tim_pattern bdg_tim_pattern_chk u_pattern_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .pm        (pm),
    .in_pre    (in_pre),
    .phase     (phase),
    .last_phase(last_phase),
    .first     (count == '0),
    .gate      (gate)
);
