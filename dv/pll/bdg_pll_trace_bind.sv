// Trace binding for output comparisons between RTL versions
bind bdg_pll bdg_pll_trace #(
    .OUT_W ($bits(out_link.data)),
    .DESC_W($bits(out_link.desc))
) u_pll_trace (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_ready      (in_link.ready),
    .in_desc_ready (in_link.desc_ready),
    .hdr_ready     (hdr.ready),
    .out_valid     (out_link.valid),
    .out_data      (out_link.data),
    .out_burst_id  (out_link.burst_id),
    .out_desc_valid(out_link.desc_valid),
    .out_desc      (out_link.desc),
    .theta         (theta),
    .freq          (freq),
    .rate          (rate),
    .nco_quarters  (nco_quarters)
);
