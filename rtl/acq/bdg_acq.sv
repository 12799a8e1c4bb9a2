// Acquisition. For each job we run one pass per 64 timing hypotheses: the
// lanes form segment sums while the ring streams the preamble region, the
// drain writes every lane's last segment, and the FFT then takes each lane's
// sums lane by lane into the detector. After the last pass the detector
// closes its last candidate, the post unit works out the result, and the
// descriptor goes back to the ring with the acq fields filled. A job with
// skip set is not searched and comes back in the next clock with acq clear.
// In PM mode the same search runs over chips, with one more set-up clock to
// form the chip count.
module bdg_acq
  import bdg_pkg::*;
#(
    parameter int MAX_FFT = 1024
) (
    input logic           clk,
    input logic           rst_n,
          bdg_acq_if.acq  ring,
          bdg_cfg_if.unit cfg,
          bdg_evt_if.acq  evt
);

  localparam int MAX_LOG2 = $clog2(MAX_FFT);
  localparam int RAIL_W = 18;
  localparam int WORD_W = 2 * RAIL_W;
  localparam int HYP_W = 11;
  localparam int MAG_W = 2 * RAIL_W;
  localparam int SUM_W = MAG_W + 21;
  localparam int CELLS_W = 22;
  localparam int COUNT_W = MAX_LOG2 + 8;
  localparam int MIN_LOG2 = 6;
  localparam int MIN_SEG = 8;
  localparam int MAX_SEG = 64;
  localparam int MAX_PASSES = 32;

  typedef enum logic [3:0] {
    ACQ_IDLE,
    ACQ_SETUP,
    ACQ_REQUEST,
    ACQ_STREAM,
    ACQ_DRAIN_GO,
    ACQ_DRAIN,
    ACQ_FFT,
    ACQ_FFT_FLUSH,
    ACQ_FINISH,
    ACQ_POST,
    ACQ_RESULT,
    ACQ_CHIPS
  } acq_state_e;

  acq_state_e                    state;
  bdg_desc_t                     job;
  logic       [            23:0] pre_poly;
  logic       [            23:0] pre_seed;

  // Settings, clamped to the supported ranges
  logic       [            13:0] preamble_len;
  logic       [             6:0] seg_len;
  logic       [             3:0] fft_log2;
  logic       [             5:0] passes;
  logic       [      MAX_LOG2:0] fft_size;
  logic       [      MAX_LOG2:0] seg_count;
  logic       [RING_INDEX_W-1:0] region;

  // PM mode: subcarrier cycles and the preamble in chips
  localparam int SC_MAX = 16;
  localparam int CHIPS_W = PREAMBLE_LEN_W;
  localparam int PRODUCT_W = PREAMBLE_LEN_W + SC_CYCLES_W;

  logic                   pm_mode;
  logic [SC_CYCLES_W-1:0] sc_cycles;
  logic [    CHIPS_W-1:0] chips;
  logic [    CHIPS_W-1:0] pattern_len;
  logic [    PRODUCT_W:0] chips_full;

  always_comb begin
    seg_len = job.prof.acq.seg_len;
    if (seg_len < 7'(MIN_SEG)) begin
      seg_len = 7'(MIN_SEG);
    end else if (seg_len > 7'(MAX_SEG)) begin
      seg_len = 7'(MAX_SEG);
    end
    fft_log2 = job.prof.acq.fft_log2;
    if (fft_log2 < 4'(MIN_LOG2)) begin
      fft_log2 = 4'(MIN_LOG2);
    end else if (fft_log2 > 4'(MAX_LOG2)) begin
      fft_log2 = 4'(MAX_LOG2);
    end
    passes = 6'(job.prof.acq.win_sym >> 5);
    if (passes == '0) begin
      passes = 6'd1;
    end else if (passes > 6'(MAX_PASSES)) begin
      passes = 6'(MAX_PASSES);
    end
  end

  assign preamble_len = job.prof.acq.preamble_len;
  assign pm_mode = job.prof.carrier.mode == CARRIER_PM;

  always_comb begin
    sc_cycles = job.prof.carrier.sc_cycles;
    if (sc_cycles == '0) begin
      sc_cycles = SC_CYCLES_W'(1);
    end else if (sc_cycles > SC_CYCLES_W'(SC_MAX)) begin
      sc_cycles = SC_CYCLES_W'(SC_MAX);
    end
  end

  assign chips_full = {PRODUCT_W'(preamble_len) * PRODUCT_W'(sc_cycles), 1'b0};

  always_ff @(posedge clk) begin
    if (state == ACQ_CHIPS) begin
      chips <= (chips_full > (PRODUCT_W + 1)'(PM_CHIPS_MAX)) ?
          CHIPS_W'(PM_CHIPS_MAX) : CHIPS_W'(chips_full);
    end
  end

  assign pattern_len = pm_mode ? chips : preamble_len;
  assign fft_size = (MAX_LOG2 + 1)'(1) << fft_log2;
  assign region = {2'b00, pattern_len, 1'b0} + RING_INDEX_W'(LANES);

  // Segment count, ceil(P / L), by a short division at job start
  logic        setup_first;
  logic        seg_start;
  logic        seg_done;
  // The quotient is at most 1,024, so its top bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [14:0] seg_quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seg_start = state == ACQ_SETUP && setup_first;

  bdg_acq_div #(
      .N_W(15),
      .D_W(7)
  ) u_seg_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (seg_start),
      .dividend(15'(pattern_len) + 15'(seg_len) - 15'd1),
      .divisor (seg_len),
      .done    (seg_done),
      .quotient(seg_quotient)
  );

  assign seg_count = (MAX_LOG2 + 1)'(seg_quotient);

  // Control
  logic [             5:0] pass;
  logic [RING_INDEX_W-1:0] received;
  logic                    sample_take;
  logic                    last_take;
  logic                    lanes_busy;
  logic                    det_busy;
  logic                    det_done;
  logic                    post_done;
  logic                    fft_start;
  logic                    feed_read;
  logic                    feed_more;
  logic [     COUNT_W-1:0] feed_count;
  logic [     COUNT_W-1:0] feed_total;
  logic [     COUNT_W-1:0] fft_latency;
  logic [      MAX_LOG2:0] feed_segment;
  logic [             6:0] feed_lane;
  logic                    fft_en;
  logic                    fft_zero;
  logic                    fft_valid;
  logic [      WORD_W-1:0] fft_out;
  logic [      WORD_W-1:0] turn_rdata;
  logic                    result_take;
  logic                    post_detect;

  assign sample_take = ring.rd_valid && ring.rd_ready;
  assign last_take   = sample_take && (received == region - 1'b1);
  // The FFT starts in the last drain clock, which saves the clock that the
  // detector's extra magnitude stage costs at the end of every pass.
  assign fft_start   = state == ACQ_DRAIN && !lanes_busy;
  assign feed_total  = COUNT_W'(fft_size) * COUNT_W'(LANES) + fft_latency - COUNT_W'(1);
  assign feed_more   = feed_count != feed_total;
  assign feed_read   = (state == ACQ_FFT) && (feed_lane < 7'(LANES)) && (feed_segment < seg_count);
  assign result_take = ring.res_valid && ring.res_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ACQ_IDLE;
      setup_first <= 1'b0;
      pass        <= '0;
      received    <= '0;
    end else begin
      case (state)
        ACQ_IDLE: begin
          if (ring.job_valid && ring.job_desc.skip) begin
            state <= ACQ_RESULT;
          end else if (ring.job_valid && ring.job_desc.prof.carrier.mode == CARRIER_PM) begin
            state       <= ACQ_CHIPS;
            setup_first <= 1'b1;
          end else if (ring.job_valid) begin
            state       <= ACQ_SETUP;
            setup_first <= 1'b1;
          end
        end
        ACQ_CHIPS:    state <= ACQ_SETUP;
        ACQ_SETUP: begin
          setup_first <= 1'b0;
          pass        <= '0;
          if (seg_done && !setup_first) begin
            state <= ACQ_REQUEST;
          end
        end
        ACQ_REQUEST: begin
          received <= '0;
          if (ring.req_ready) begin
            state <= ACQ_STREAM;
          end
        end
        ACQ_STREAM: begin
          if (sample_take) begin
            received <= received + 1'b1;
          end
          if (last_take) begin
            state <= ACQ_DRAIN_GO;
          end
        end
        ACQ_DRAIN_GO: state <= ACQ_DRAIN;
        ACQ_DRAIN: begin
          if (!lanes_busy) begin
            state <= ACQ_FFT;
          end
        end
        ACQ_FFT: begin
          if (!feed_more) begin
            state <= ACQ_FFT_FLUSH;
          end
        end
        ACQ_FFT_FLUSH: begin
          if (!fft_en && !fft_valid && !det_busy) begin
            pass <= pass + 1'b1;
            if (pass + 1'b1 == passes) begin
              state <= ACQ_FINISH;
            end else begin
              state <= ACQ_REQUEST;
            end
          end
        end
        ACQ_FINISH: begin
          if (det_done) begin
            state <= ACQ_POST;
          end
        end
        ACQ_POST: begin
          if (post_done) begin
            state <= ACQ_RESULT;
          end
        end
        ACQ_RESULT: begin
          if (ring.res_ready) begin
            state <= ACQ_IDLE;
          end
        end
        default:      state <= ACQ_IDLE;
      endcase
    end
  end

  // Job latch
  logic skipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skipped <= 1'b0;
    end else if (state == ACQ_IDLE && ring.job_valid) begin
      skipped <= ring.job_desc.skip;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ACQ_IDLE && ring.job_valid) begin
      job      <= ring.job_desc;
      pre_poly <= cfg.cfg.pre_poly;
      pre_seed <= cfg.cfg.pre_seed;
    end
  end

  // FFT feed: read a lane's segment sums, then zeros up to N, then the flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_count   <= '0;
      feed_segment <= '0;
      feed_lane    <= '0;
      fft_en       <= 1'b0;
      fft_zero     <= 1'b1;
    end else if (fft_start) begin
      feed_count   <= '0;
      feed_segment <= '0;
      feed_lane    <= '0;
      fft_en       <= 1'b0;
      fft_zero     <= 1'b1;
    end else begin
      fft_en   <= (state == ACQ_FFT) && feed_more;
      fft_zero <= !feed_read;
      if ((state == ACQ_FFT) && feed_more) begin
        feed_count <= feed_count + 1'b1;
        if (feed_lane < 7'(LANES)) begin
          if (feed_segment == fft_size - 1'b1) begin
            feed_segment <= '0;
            feed_lane    <= feed_lane + 1'b1;
          end else begin
            feed_segment <= feed_segment + 1'b1;
          end
        end
      end
    end
  end

  // Lanes and corner turn
  logic [3:0]               bank_we;
  logic [3:0][MAX_LOG2+3:0] bank_addr;
  logic [3:0][  WORD_W-1:0] bank_wdata;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0][        15:0] close_vector;
  /* verilator lint_on UNUSEDSIGNAL */

  bdg_acq_lanes #(
      .MAX_LOG2(MAX_LOG2),
      .RAIL_W  (RAIL_W)
  ) u_lanes (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_start  (state == ACQ_REQUEST),
      .pm_mode     (pm_mode),
      .sc_cycles   (sc_cycles),
      .pre_poly    (pre_poly),
      .pre_seed    (pre_seed),
      .preamble_len(pattern_len),
      .seg_len     (seg_len),
      .seg_count   (seg_count),
      .in_valid    (sample_take),
      .in_sample   (ring.rd_sample),
      .drain       (state == ACQ_DRAIN_GO),
      .bank_we     (bank_we),
      .bank_addr   (bank_addr),
      .bank_wdata  (bank_wdata),
      .busy        (lanes_busy),
      .close_vector(close_vector)
  );

  bdg_acq_turn #(
      .MAX_LOG2(MAX_LOG2),
      .WORD_W  (WORD_W)
  ) u_turn (
      .clk    (clk),
      .wr_en  (bank_we),
      .wr_addr(bank_addr),
      .wr_data(bank_wdata),
      .rd_en  (feed_read),
      .rd_bank(feed_lane[5:4]),
      .rd_addr({feed_lane[3:0], feed_segment[MAX_LOG2-1:0]}),
      .rd_data(turn_rdata)
  );

  // FFT
  bdg_acq_fft #(
      .MAX_LOG2(MAX_LOG2),
      .RAIL_W  (RAIL_W),
      .COUNT_W (COUNT_W)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (fft_en),
      .start    (fft_start),
      .fft_log2 (fft_log2),
      .din      (fft_zero ? '0 : turn_rdata),
      .out_valid(fft_valid),
      .dout     (fft_out),
      .latency  (fft_latency)
  );

  // Detector
  logic                       mag_busy;
  logic                       peak_busy;
  logic                       cell_valid;
  logic                       cell_end;
  logic        [MAX_LOG2-1:0] cell_bin;
  logic                       cell_searched;
  logic        [   MAG_W-1:0] cell_mag;
  logic        [  WORD_W-1:0] cell_data;
  logic        [  WORD_W-1:0] cell_data_late;
  logic                       cell_early_larger;
  logic        [   MAG_W-1:0] peak_mag;
  logic        [   HYP_W-1:0] peak_hyp;
  logic        [MAX_LOG2-1:0] peak_bin;
  logic signed [  RAIL_W-1:0] peak_re;
  logic signed [  RAIL_W-1:0] peak_im;
  logic        [   MAG_W-1:0] time_prev;
  logic        [   MAG_W-1:0] time_next;
  logic        [   MAG_W-1:0] freq_prev;
  logic        [   MAG_W-1:0] freq_next;
  logic        [   SUM_W-1:0] cell_sum;
  logic        [ CELLS_W-1:0] cell_count;
  logic        [   HYP_W-1:0] chip_hyp;
  logic        [  WORD_W-1:0] chip_centre;
  logic        [  WORD_W-1:0] chip_early;
  logic        [  WORD_W-1:0] chip_late;

  assign det_busy = mag_busy || peak_busy;

  bdg_acq_mag #(
      .MAX_LOG2(MAX_LOG2),
      .RAIL_W  (RAIL_W),
      .MAG_W   (MAG_W)
  ) u_mag (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (seg_start),
      .pm_mode          (pm_mode),
      .fft_log2         (fft_log2),
      .bin_limit        (job.prof.acq.bin_limit),
      .in_valid         (fft_valid),
      .in_data          (fft_out),
      .cell_valid       (cell_valid),
      .cell_end         (cell_end),
      .cell_bin         (cell_bin),
      .cell_searched    (cell_searched),
      .cell_mag         (cell_mag),
      .cell_data        (cell_data),
      .cell_data_late   (cell_data_late),
      .cell_early_larger(cell_early_larger),
      .busy             (mag_busy)
  );

  bdg_acq_det #(
      .MAX_LOG2(MAX_LOG2),
      .RAIL_W  (RAIL_W),
      .HYP_W   (HYP_W),
      .MAG_W   (MAG_W),
      .SUM_W   (SUM_W),
      .CELLS_W (CELLS_W)
  ) u_det (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (seg_start),
      .fft_log2         (fft_log2),
      .bin_limit        (job.prof.acq.bin_limit),
      .pm_mode          (pm_mode),
      .cell_valid       (cell_valid),
      .cell_end         (cell_end),
      .cell_bin         (cell_bin),
      .cell_searched    (cell_searched),
      .cell_mag         (cell_mag),
      .cell_data        (cell_data),
      .cell_data_late   (cell_data_late),
      .cell_early_larger(cell_early_larger),
      .finish           (state == ACQ_FINISH),
      .done             (det_done),
      .busy             (peak_busy),
      .peak_mag         (peak_mag),
      .peak_hyp         (peak_hyp),
      .peak_bin         (peak_bin),
      .peak_re          (peak_re),
      .peak_im          (peak_im),
      .time_prev        (time_prev),
      .time_next        (time_next),
      .freq_prev        (freq_prev),
      .freq_next        (freq_next),
      .cell_sum         (cell_sum),
      .cell_count       (cell_count),
      .chip_hyp         (chip_hyp),
      .chip_centre      (chip_centre),
      .chip_early       (chip_early),
      .chip_late        (chip_late)
  );

  // Result arithmetic
  bdg_acq_res_t result;

  bdg_acq_post #(
      .MAX_LOG2(MAX_LOG2),
      .RAIL_W  (RAIL_W),
      .HYP_W   (HYP_W),
      .MAG_W   (MAG_W),
      .SUM_W   (SUM_W),
      .CELLS_W (CELLS_W)
  ) u_post (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (state == ACQ_FINISH && det_done),
      .pm_mode      (pm_mode),
      .fft_log2     (fft_log2),
      .cfar_alpha   (job.prof.acq.cfar_alpha),
      .freq_scale   (job.prof.acq.freq_scale),
      .sample_period(job.prof.sample_period),
      .win_time     (job.win_time),
      .peak_mag     (peak_mag),
      .peak_hyp     (peak_hyp),
      .peak_bin     (peak_bin),
      .peak_re      (peak_re),
      .peak_im      (peak_im),
      .time_prev    (time_prev),
      .time_next    (time_next),
      .freq_prev    (freq_prev),
      .freq_next    (freq_next),
      .cell_sum     (cell_sum),
      .cell_count   (cell_count),
      .chip_hyp     (chip_hyp),
      .chip_centre  (chip_centre),
      .chip_early   (chip_early),
      .chip_late    (chip_late),
      .done         (post_done),
      .detect       (post_detect),
      .index        (result.index),
      .index_frac   (result.index_frac),
      .freq         (result.freq),
      .phase        (result.phase),
      .amplitude    (result.amplitude),
      .peak         (result.peak),
      .noise        (result.noise),
      .arrival_time (result.arrival_time)
  );

  assign result.detect   = post_detect;
  assign result.peak_bin = 10'(peak_bin);
  assign result.peak_hyp = peak_hyp;

  // Ports
  always_comb begin
    ring.res_desc = job;
    if (!skipped) begin
      ring.res_desc.acq = result;
      ring.res_desc.flags.no_detect = !post_detect;
    end else begin
      ring.res_desc.acq = '0;
    end
  end

  assign ring.job_ready = rst_n && (state == ACQ_IDLE);
  assign ring.req_valid = rst_n && (state == ACQ_REQUEST);
  assign ring.req_start = RING_INDEX_W'({pass, 6'd0});
  assign ring.req_count = region;
  assign ring.rd_ready  = rst_n && (state == ACQ_STREAM);
  assign ring.res_valid = rst_n && (state == ACQ_RESULT);

  assign evt.detected   = result_take && ring.res_desc.acq.detect;

endmodule
