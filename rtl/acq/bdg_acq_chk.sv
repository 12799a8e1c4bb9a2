// Acquisition checker
module bdg_acq_chk
  import bdg_pkg::*;
#(
    parameter int MAX_LOG2 = 10,
    parameter int WORD_W   = 36
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 job_valid,
    input logic                                 job_ready,
    input bdg_desc_t                            job_desc,
    input logic                                 req_valid,
    input logic                                 req_ready,
    input logic        [RING_INDEX_W-1:0]       req_start,
    input logic        [RING_INDEX_W-1:0]       req_count,
    input logic                                 rd_valid,
    input logic                                 rd_ready,
    input bdg_sample_t                          rd_sample,
    input logic                                 rd_last,
    input logic                                 res_valid,
    input logic                                 res_ready,
    input bdg_desc_t                            res_desc,
    input logic                                 detected,
    input logic                                 last_take,
    input logic        [             3:0][15:0] close_vector,
    input logic        [             3:0]       bank_we,
    input logic                                 feed_read,
    input logic        [             1:0]       feed_bank,
    input logic                                 frame_end,
    input logic                                 reads_idle,
    input logic                                 det_busy,
    input logic                                 buffer_rd_en,
    input logic        [    MAX_LOG2+1:0]       buffer_rd_addr,
    input logic                                 buffer_wr_en,
    input logic        [    MAX_LOG2+1:0]       buffer_wr_addr,

    // PM mode
    input logic                pm_mode,
    input logic [         4:0] sc_cycles,
    input logic [         5:0] lane_chip,
    input logic                hold_rd_en,
    input logic [MAX_LOG2-1:0] hold_rd_addr,
    input logic                hold_wr_en,
    input logic [MAX_LOG2-1:0] hold_wr_addr,
    input logic                pair_valid,
    input logic                angle_start,
    input logic                angle_fits,
    input logic                divisions_done,
    input logic                chip_done,
    input logic [         3:0] fft_log2,
    input logic                post_active,
    input logic                det_done,
    input logic                peak_valid,

    // Delay lines of the first six FFT stages, which every size has
    input logic [5:0]             delay_en,
    input logic [5:0]             delay_ram,
    input logic [5:0][MAX_LOG2:0] delay_depth,

    // Shift register tap of the one-slot delay line in the last stage
    input logic       tail_en,
    input logic [0:0] tail_tap
);

  localparam int BUFFER_DEPTH = 3 << MAX_LOG2;

  // Only the first six stages are wired, so a RAM delay further down would go unchecked
  if ((((1 << MAX_LOG2) >> 7) * WORD_W) > 4096) begin : g_stage_check
    $fatal(1, "bdg_acq_chk: FFT stage 6 and later may hold a RAM delay line");
  end

  // Valid held with stable payload until accepted
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      job_desc
  ));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_start
  ) && $stable(
      req_count
  ));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_sample
  ) && $stable(
      rd_last
  ));

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res_ready |=> res_valid && $stable(
      res_desc
  ));

  // One request at a time, never while its stream is open
  a_req_closed :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !rd_ready);

  // The ring's last flag agrees with the requested count
  a_rd_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && rd_ready |-> rd_last == last_take);

  // Nothing is accepted or offered while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !job_ready && !req_valid && !rd_ready && !res_valid);

  // A skipped job comes straight back with acq cleared and no ring read
  a_skip_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready && job_desc.skip |=> res_valid && !req_valid && (res_desc.acq == '0));

  // Detection event only with a detected result being taken
  a_detected :
  assert property (@(posedge clk) disable iff (!rst_n)
    detected |-> res_valid && res_ready && res_desc.acq.detect);

  // Corner turn: one close per bank per clock, and no write meets a read
  for (genvar b = 0; b < 4; b++) begin : g_bank
    a_one_close :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(close_vector[b]));

    a_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_we[b] && feed_read && feed_bank == 2'(b)));
  end

  // Detector neighbour reads finish inside one frame
  a_reads_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> reads_idle);

  // The detector goes idle a fixed time after its last frame, whatever the
  // peak's neighbours, because the pass length depends on it.
  a_det_tail :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      det_busy
  ) && $past(
      rst_n
  ) |-> $past(
      frame_end, 5
  ));

  // A RAM delay line reads one slot ahead of its write, which needs two slots
  for (genvar s = 0; s < 6; s++) begin : g_delay
    a_delay_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
      delay_ram[s] && delay_en[s] |-> delay_depth[s] >= (MAX_LOG2 + 1)'(2));

    // The pointer or tap stays inside the line
    a_delay_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
      delay_en[s] |-> int'(delay_depth[s]) <= ((1 << MAX_LOG2) >> (s + 1)));
  end

  a_tail_tap :
  assert property (@(posedge clk) disable iff (!rst_n) tail_en |-> tail_tap == 1'b0);

  // Magnitude buffer addresses stay inside its three frames
  a_buffer_rd :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_rd_en |-> int'(buffer_rd_addr) < BUFFER_DEPTH);
  a_buffer_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_wr_en |-> int'(buffer_wr_addr) < BUFFER_DEPTH);

  // PM: the chip counter stays inside one symbol of 2 Nsc chips while streaming
  a_pm_chip :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_mode && rd_ready |-> lane_chip <= {sc_cycles - 5'd1, 1'b1});

  // PM: every request fits the chip limit, 2 x 8,192 + 64 samples
  a_pm_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_mode && req_valid |-> int'(req_count) <= 2 * PM_CHIPS_MAX + 64);

  // PSK forms no pair cells and leaves the hold buffer alone
  a_psk_no_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pm_mode |-> !pair_valid && !hold_rd_en && !hold_wr_en);

  // The hold buffer reads a bin before it is overwritten, never in the same clock
  a_hold_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_rd_en && hold_wr_en |-> hold_rd_addr != hold_wr_addr);

  // The normalized values fit the CORDIC when it starts
  a_chip_fits :
  assert property (@(posedge clk) disable iff (!rst_n) angle_start |-> angle_fits);

  // The job's settings hold from the latch until the result is taken, and
  // the clamp keeps the FFT size inside the supported range. Both test the
  // sampled rst_n as well, because disable iff sees the new rst_n in the
  // clock that leaves reset, while job_ready is still low and no job is held.
  a_job_steady :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !job_ready |=> $stable(
      pm_mode
  ) && $stable(
      fft_log2
  ));

  a_fft_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !job_ready |-> fft_log2 >= 4'd6 && int'(fft_log2) <= MAX_LOG2);

  // PM: the end-of-job arithmetic and the chip timing read the detector's
  // peak only once it is final and holds a merged cell
  a_pm_peak_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_mode && post_active |-> det_done && peak_valid);

  // Chip timing ends before the divisions, so PM adds no clock to the final arithmetic
  a_chip_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) pm_mode && $rose(
      divisions_done
  ) |-> chip_done);

endmodule
