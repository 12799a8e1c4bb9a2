// Checker binding for the carrier loop
bind bdg_pll bdg_pll_chk #(
    .QUEUE_DEPTH(bdg_pll_pkg::QUEUE_DEPTH),
    .FIFO_DEPTH (FIFO_DEPTH)
) u_pll_chk (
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
    .hdr_valid     (hdr.valid),
    .hdr_ready     (hdr.ready),
    .hdr_burst_id  (hdr.burst_id),
    .burst_id      (burst_id),
    .queue_count   (queue_count),
    .fifo_count    (fifo_count),
    .fifo_push     (fifo_push),
    .fifo_pop      (fifo_pop)
);
