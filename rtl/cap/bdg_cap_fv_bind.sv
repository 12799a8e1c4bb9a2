// Binding of the replayed sample checker
bind bdg_cap bdg_cap_fv_chk #(
    .WINDOW_LEN_W(WINDOW_LEN_W)
) u_fv_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .win_valid        (win.valid),
    .win_sow          (win.sow),
    .win_in_win       (win.in_win),
    .win_eow          (win.eow),
    .win_burst_id     (win.burst_id),
    .win_sample       (win.sample),
    .overrun          (evt.overrun),
    .win_desc_valid   (win_desc.valid),
    .win_desc_ready   (win_desc.ready),
    .win_desc         (win_desc.desc),
    .replay_valid     (replay.valid),
    .replay_ready     (replay.ready),
    .replay_data      (replay.data),
    .replay_desc_valid(replay.desc_valid),
    .replay_desc_ready(replay.desc_ready),
    .replay_desc      (replay.desc),
    .acq_job_valid    (acq.job_valid),
    .acq_job_ready    (acq.job_ready),
    .acq_job_burst_id (acq.job_desc.burst_id),
    .acq_req_valid    (acq.req_valid),
    .acq_req_ready    (acq.req_ready),
    .acq_req_start    (acq.req_start),
    .acq_req_count    (acq.req_count),
    .acq_rd_valid     (acq.rd_valid),
    .acq_rd_ready     (acq.rd_ready),
    .acq_rd_sample    (acq.rd_sample),
    .acq_rd_last      (acq.rd_last)
);
