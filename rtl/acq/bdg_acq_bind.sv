// Checker binding for acquisition
bind bdg_acq bdg_acq_chk #(
    .MAX_LOG2(MAX_LOG2),
    .WORD_W  (WORD_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(ring.job_valid),
    .job_ready(ring.job_ready),
    .job_desc(ring.job_desc),
    .req_valid(ring.req_valid),
    .req_ready(ring.req_ready),
    .req_start(ring.req_start),
    .req_count(ring.req_count),
    .rd_valid(ring.rd_valid),
    .rd_ready(ring.rd_ready),
    .rd_sample(ring.rd_sample),
    .rd_last(ring.rd_last),
    .res_valid(ring.res_valid),
    .res_ready(ring.res_ready),
    .res_desc(ring.res_desc),
    .detected(evt.detected),
    .last_take(last_take),
    .close_vector(close_vector),
    .bank_we(bank_we),
    .feed_read(feed_read),
    .feed_bank(feed_lane[5:4]),
    .frame_end(u_det.cell_valid && u_det.cell_end),
    .reads_idle(u_det.read_state == 3'd0),
    .det_busy(det_busy),
    .buffer_rd_en(u_det.u_buffer.rd_en),
    .buffer_rd_addr(u_det.u_buffer.rd_addr),
    .buffer_wr_en(u_det.u_buffer.wr_en),
    .buffer_wr_addr(u_det.u_buffer.wr_addr),
    .delay_en({
      u_fft.g_stage[5].u_stage.u_delay.en,
      u_fft.g_stage[4].u_stage.u_delay.en,
      u_fft.g_stage[3].u_stage.u_delay.en,
      u_fft.g_stage[2].u_stage.u_delay.en,
      u_fft.g_stage[1].u_stage.u_delay.en,
      u_fft.g_stage[0].u_stage.u_delay.en
    }),
    .delay_ram({
      u_fft.g_stage[5].u_stage.u_delay.USE_RAM,
      u_fft.g_stage[4].u_stage.u_delay.USE_RAM,
      u_fft.g_stage[3].u_stage.u_delay.USE_RAM,
      u_fft.g_stage[2].u_stage.u_delay.USE_RAM,
      u_fft.g_stage[1].u_stage.u_delay.USE_RAM,
      u_fft.g_stage[0].u_stage.u_delay.USE_RAM
    }),
    .delay_depth({
      (MAX_LOG2 + 1)'(u_fft.g_stage[5].u_stage.u_delay.depth),
      (MAX_LOG2 + 1)'(u_fft.g_stage[4].u_stage.u_delay.depth),
      (MAX_LOG2 + 1)'(u_fft.g_stage[3].u_stage.u_delay.depth),
      (MAX_LOG2 + 1)'(u_fft.g_stage[2].u_stage.u_delay.depth),
      (MAX_LOG2 + 1)'(u_fft.g_stage[1].u_stage.u_delay.depth),
      (MAX_LOG2 + 1)'(u_fft.g_stage[0].u_stage.u_delay.depth)
    }),
    .tail_en(u_fft.g_stage[MAX_LOG2-1].u_stage.u_delay.en),
    .tail_tap(u_fft.g_stage[MAX_LOG2-1].u_stage.u_delay.g_flops.tap)
);
