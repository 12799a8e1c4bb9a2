// Symbol timing recovery. A timing NCO walks over the input samples and fires
// one Farrow engine at each on-time instant and a second one at each midpoint.
// The Gardner detector, gated by the known preamble transitions, feeds a
// second-order loop whose period for symbol k uses the error of symbol k-8.
// Periods are computed ahead into a two-entry queue, so the input only waits
// when an instant is due and its period is not ready yet. The path from an
// on-time instant to the period that uses its error is 15 clocks, which at one
// sample per clock is just inside the 8-symbol loop delay.
module bdg_tim
  import bdg_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          bdg_link_if.dst in_link,
          bdg_link_if.src out_link,

    bdg_cfg_if.unit cfg
);

  localparam int LOOP_DELAY = 8;
  localparam int FRAC_W = 32;
  localparam int NCO_W = FRAC_W + 4;
  localparam int PERIOD_W = FRAC_W + 3;
  localparam int ERR_W = 18;
  localparam int ERR_HALF_W = ERR_W / 2;
  localparam int GAIN_PART_W = ERR_HALF_W + 1 + 9;
  localparam int TERM_W = 36;
  localparam int INT_W = 32;
  localparam logic signed [INT_W-1:0] INT_LIMIT = 32'sd67108864;
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_PTR_W = 4;
  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_PTR_W = 4;
  localparam int FIFO_RESERVE = 8;
  localparam int ENGINE_LATENCY = 7;
  localparam int SHORT_W = 31;
  localparam logic signed [SHORT_W-1:0] KI_LIMIT = 31'sd268435456;

  // Queue and FIFO pointers wrap on their own
  if (QUEUE_DEPTH != (1 << QUEUE_PTR_W)) begin : g_queue_depth_check
    $fatal(1, "bdg_tim: error queue depth %0d is not 2**%0d", QUEUE_DEPTH, QUEUE_PTR_W);
  end
  if (FIFO_DEPTH != (1 << FIFO_PTR_W)) begin : g_fifo_depth_check
    $fatal(1, "bdg_tim: output FIFO depth %0d is not 2**%0d", FIFO_DEPTH, FIFO_PTR_W);
  end

  typedef enum logic [2:0] {
    IDLE,
    START_OUT,
    RUN,
    DRAIN,
    END_OUT,
    SKIP_WAIT,
    SKIP_END
  } state_e;

  state_e state;
  state_e state_next;
  bdg_desc_t start_desc;
  bdg_desc_t end_desc;
  logic end_seen;
  logic [BURST_ID_W-1:0] burst_id;

  logic data_fire;
  logic desc_fire;
  assign data_fire = in_link.valid && in_link.ready;
  assign desc_fire = in_link.desc_valid && in_link.desc_ready;

  bdg_sample_t in_sample;
  assign in_sample = $bits(bdg_sample_t)'(in_link.data);

  // ---------------------------------------------------------------------------
  // Timing NCO and instants
  // ---------------------------------------------------------------------------

  logic [NCO_W-1:0] remainder;
  logic [PERIOD_W-1:0] period_queue[2];
  logic [1:0] period_count;
  logic period_rd;
  logic period_wr;
  logic [PERIOD_W-1:0] period;
  assign period = period_queue[period_rd];

  logic ontime_due;
  logic [2:0] mid_wait;
  logic mid_pending;
  logic [15:0] mid_pending_mu;
  assign ontime_due = (remainder[NCO_W-1:FRAC_W] == '0);

  logic [FIFO_PTR_W:0] fifo_count;
  logic [4:0] inflight;
  logic room;
  assign room = (32'(fifo_count) + 32'(inflight)) <= (FIFO_DEPTH - FIFO_RESERVE);

  logic can_take;
  assign can_take = (state == RUN) && !end_seen && room && !(ontime_due && period_count == '0);

  always_comb begin
    in_link.ready = 1'b0;
    in_link.desc_ready = 1'b0;
    if (rst_n) begin
      case (state)
        IDLE, SKIP_WAIT: in_link.desc_ready = 1'b1;
        RUN: begin
          in_link.ready = can_take;
          in_link.desc_ready = !end_seen;
        end
        default: ;
      endcase
    end
  end

  logic accept;
  assign accept = (state == RUN) && data_fire;

  // Midpoint of the interval that starts at this on-time instant
  /* verilator lint_off UNUSEDSIGNAL */
  // Fraction bits below the 16-bit mu are dropped
  logic [NCO_W-1:0] mid_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mid_now;
  assign mid_sum = remainder + NCO_W'(period >> 1);
  assign mid_now = (mid_sum[NCO_W-1:FRAC_W] == '0);

  // A later midpoint waits floor(s) accepted samples, at most 4 because r < 1
  // and the period is below 8. It is due no later than the next on-time
  // instant, because the half period never reaches past the whole one.
  logic mid_due;
  assign mid_pending = (mid_wait != '0);
  assign mid_due = accept && (mid_wait == 3'd1);

  logic fire_ontime;
  logic fire_mid;
  logic [15:0] mu_ontime;
  logic [15:0] mu_mid;
  assign fire_ontime = accept && ontime_due;
  assign mu_ontime   = remainder[FRAC_W-1:FRAC_W-16];
  always_comb begin
    fire_mid = 1'b0;
    mu_mid   = mid_pending_mu;
    if (mid_due) fire_mid = 1'b1;
    else if (fire_ontime && mid_now) begin
      fire_mid = 1'b1;
      mu_mid   = mid_sum[FRAC_W-1:FRAC_W-16];
    end
  end

  // Tap line: samples n-4 to n-1 before sample n is shifted in
  bdg_sample_t taps[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < 4; t++) taps[t] <= '0;
    end else begin
      if (state == IDLE) begin
        for (int t = 0; t < 4; t++) taps[t] <= '0;
      end else if (accept) begin
        taps[0] <= taps[1];
        taps[1] <= taps[2];
        taps[2] <= taps[3];
        taps[3] <= in_sample;
      end
    end
  end

  logic ontime_valid;
  logic signed [SYMBOL_W-1:0] ontime_i;
  logic signed [SYMBOL_W-1:0] ontime_q;
  logic mid_valid;
  logic signed [SYMBOL_W-1:0] mid_i;
  logic signed [SYMBOL_W-1:0] mid_q;

  // A midpoint that was pending belongs before the on-time symbol that may
  // leave the engines with it, so the detector must take it at once
  logic [ENGINE_LATENCY-1:0] mid_late_pipe;
  logic mid_late;
  always_ff @(posedge clk) begin
    if (!rst_n) mid_late_pipe <= '0;
    else mid_late_pipe <= {mid_late_pipe[ENGINE_LATENCY-2:0], mid_due};
  end
  assign mid_late = mid_late_pipe[ENGINE_LATENCY-1];

  // The engines start on the accepted sample n, which is not in the tap line yet
  bdg_tim_farrow u_ontime (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire_ontime),
      .mu       (mu_ontime),
      .tap_old  (taps[1]),
      .tap_base (taps[2]),
      .tap_next (taps[3]),
      .tap_far  (in_sample),
      .out_valid(ontime_valid),
      .out_i    (ontime_i),
      .out_q    (ontime_q)
  );

  bdg_tim_farrow u_mid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire_mid),
      .mu       (mu_mid),
      .tap_old  (taps[1]),
      .tap_base (taps[2]),
      .tap_next (taps[3]),
      .tap_far  (in_sample),
      .out_valid(mid_valid),
      .out_i    (mid_i),
      .out_q    (mid_q)
  );

  // ---------------------------------------------------------------------------
  // Gardner detector
  // ---------------------------------------------------------------------------

  logic pattern_gate;
  logic signed [SYMBOL_W-1:0] prev_i;
  logic signed [SYMBOL_W-1:0] prev_q;
  logic signed [SYMBOL_W-1:0] held_mid_i;
  logic signed [SYMBOL_W-1:0] held_mid_q;

  logic g1_valid;
  logic g1_gate;
  logic signed [SYMBOL_W:0] g1_diff_i;
  logic signed [SYMBOL_W:0] g1_diff_q;
  logic signed [SYMBOL_W-1:0] g1_mid_i;
  logic signed [SYMBOL_W-1:0] g1_mid_q;
  logic g2_valid;
  logic g2_gate;
  logic signed [SYMBOL_W+8:0] g2_high_i;
  logic signed [SYMBOL_W+8:0] g2_high_q;
  logic signed [SYMBOL_W+8:0] g2_low_i;
  logic signed [SYMBOL_W+8:0] g2_low_q;
  logic g3_valid;
  logic g3_gate;
  logic signed [2*SYMBOL_W:0] g3_prod_i;
  logic signed [2*SYMBOL_W:0] g3_prod_q;
  logic g4_valid;
  logic signed [ERR_W-1:0] g4_error;
  logic g5_valid;
  logic signed [GAIN_PART_W-1:0] g5_ki[4];
  logic signed [GAIN_PART_W-1:0] g5_kp[4];
  logic g6_valid;
  logic signed [TERM_W-1:0] g6_ki;
  logic signed [TERM_W-1:0] g6_kp;

  // Multiplier halves: a signed high byte and an unsigned low byte
  function automatic logic signed [8:0] byte_low(logic [7:0] value);
    return $signed({1'b0, value});
  endfunction

  logic signed [2*SYMBOL_W+1:0] gardner_sum;
  logic signed [2*SYMBOL_W+1:0] gardner_scaled;
  assign gardner_sum = (2 * SYMBOL_W + 2)'(g3_prod_i) + (2 * SYMBOL_W + 2)'(g3_prod_q);
  assign gardner_scaled = gardner_sum >>> 12;

  bdg_gain_t ki_gain;
  bdg_gain_t kp_gain;
  assign ki_gain = start_desc.prof.tim.ki;
  assign kp_gain = start_desc.prof.tim.kp;

  // The mantissas feed the gain products from their own registers, one clock
  // behind START, to keep the wide descriptor register off those paths. The
  // first loop error of a burst reaches them many clocks later.
  logic [15:0] ki_mant;
  logic [15:0] kp_mant;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ki_mant <= '0;
      kp_mant <= '0;
    end else begin
      ki_mant <= ki_gain.mant;
      kp_mant <= kp_gain.mant;
    end
  end

  // Error halves: a signed high part and an unsigned low part
  logic signed [ERR_W-ERR_HALF_W-1:0] error_high;
  logic signed [ERR_HALF_W:0] error_low;
  assign error_high = $signed(g4_error[ERR_W-1:ERR_HALF_W]);
  assign error_low  = $signed({1'b0, g4_error[ERR_HALF_W-1:0]});

  bdg_tim_pattern u_pattern (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (state == IDLE),
      .step        (ontime_valid),
      .pre_seed    (cfg.cfg.pre_seed),
      .pre_poly    (cfg.cfg.pre_poly),
      .preamble_len(start_desc.prof.acq.preamble_len),
      .carrier     (start_desc.prof.carrier),
      .gate        (pattern_gate)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_i <= '0;
      prev_q <= '0;
      held_mid_i <= '0;
      held_mid_q <= '0;
      g1_valid <= 1'b0;
      g1_gate <= 1'b0;
      g1_diff_i <= '0;
      g1_diff_q <= '0;
      g1_mid_i <= '0;
      g1_mid_q <= '0;
      g2_valid <= 1'b0;
      g2_gate <= 1'b0;
      g2_high_i <= '0;
      g2_high_q <= '0;
      g2_low_i <= '0;
      g2_low_q <= '0;
      g3_valid <= 1'b0;
      g3_gate <= 1'b0;
      g3_prod_i <= '0;
      g3_prod_q <= '0;
      g4_valid <= 1'b0;
      g4_error <= '0;
      g5_valid <= 1'b0;
      for (int p = 0; p < 4; p++) begin
        g5_ki[p] <= '0;
        g5_kp[p] <= '0;
      end
      g6_valid <= 1'b0;
      g6_ki <= '0;
      g6_kp <= '0;
    end else begin
      g1_valid <= 1'b0;
      if (state != IDLE && ontime_valid) begin
        g1_valid <= 1'b1;
        g1_gate <= pattern_gate;
        g1_diff_i <= (SYMBOL_W + 1)'(ontime_i) - (SYMBOL_W + 1)'(prev_i);
        g1_diff_q <= (SYMBOL_W + 1)'(ontime_q) - (SYMBOL_W + 1)'(prev_q);
        g1_mid_i <= (mid_valid && mid_late) ? mid_i : held_mid_i;
        g1_mid_q <= (mid_valid && mid_late) ? mid_q : held_mid_q;
        prev_i <= ontime_i;
        prev_q <= ontime_q;
      end
      // The midpoint after symbol k arrives no earlier than symbol k
      if (mid_valid) begin
        held_mid_i <= mid_i;
        held_mid_q <= mid_q;
      end

      // Gardner products in halves
      g2_valid  <= g1_valid;
      g2_gate   <= g1_gate;
      g2_high_i <= g1_mid_i * $signed(g1_diff_i[SYMBOL_W:8]);
      g2_high_q <= g1_mid_q * $signed(g1_diff_q[SYMBOL_W:8]);
      g2_low_i  <= g1_mid_i * byte_low(g1_diff_i[7:0]);
      g2_low_q  <= g1_mid_q * byte_low(g1_diff_q[7:0]);

      g3_valid  <= g2_valid;
      g3_gate   <= g2_gate;
      g3_prod_i <= ((2 * SYMBOL_W + 1)'(g2_high_i) <<< 8) + (2 * SYMBOL_W + 1)'(g2_low_i);
      g3_prod_q <= ((2 * SYMBOL_W + 1)'(g2_high_q) <<< 8) + (2 * SYMBOL_W + 1)'(g2_low_q);

      // Scale and saturate
      g4_valid  <= g3_valid;
      if (!g3_gate) g4_error <= '0;
      else if (gardner_scaled > (2 * SYMBOL_W + 2)'(131071)) g4_error <= 18'sd131071;
      else if (gardner_scaled < -(2 * SYMBOL_W + 2)'(131071)) g4_error <= -18'sd131071;
      else g4_error <= ERR_W'(gardner_scaled);

      // Gain products in quarters, {error half, mantissa byte}
      g5_valid <= g4_valid;
      g5_ki[0] <= error_high * byte_low(ki_mant[15:8]);
      g5_ki[1] <= error_high * byte_low(ki_mant[7:0]);
      g5_ki[2] <= error_low * byte_low(ki_mant[15:8]);
      g5_ki[3] <= error_low * byte_low(ki_mant[7:0]);
      g5_kp[0] <= error_high * byte_low(kp_mant[15:8]);
      g5_kp[1] <= error_high * byte_low(kp_mant[7:0]);
      g5_kp[2] <= error_low * byte_low(kp_mant[15:8]);
      g5_kp[3] <= error_low * byte_low(kp_mant[7:0]);

      g6_valid <= g5_valid;
      g6_ki <= (TERM_W'(g5_ki[0]) <<< (ERR_HALF_W + 8)) + (TERM_W'(g5_ki[1]) <<< ERR_HALF_W)
          + (TERM_W'(g5_ki[2]) <<< 8) + TERM_W'(g5_ki[3]);
      g6_kp <= (TERM_W'(g5_kp[0]) <<< (ERR_HALF_W + 8)) + (TERM_W'(g5_kp[1]) <<< ERR_HALF_W)
          + (TERM_W'(g5_kp[2]) <<< 8) + TERM_W'(g5_kp[3]);

      // END can leave while the last errors of a burst are still in these
      // stages. They are dropped between bursts, because a burst that follows
      // at once would take them as its own and run one symbol late.
      if (state == IDLE) begin
        g2_valid <= 1'b0;
        g3_valid <= 1'b0;
        g4_valid <= 1'b0;
        g5_valid <= 1'b0;
        g6_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop error queue and period computation
  // ---------------------------------------------------------------------------

  // Unshifted gain products wait in the queue, and the head register holds the
  // shifted terms of the oldest error
  logic signed [TERM_W-1:0] queue_ki[QUEUE_DEPTH];
  logic signed [TERM_W-1:0] queue_kp[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr;
  logic [QUEUE_PTR_W-1:0] queue_rd;
  logic [QUEUE_PTR_W:0] queue_count;
  logic queue_push;
  logic queue_pop;

  logic head_valid;
  logic [PERIOD_W-1:0] head_ki;
  logic [PERIOD_W-1:0] head_kp;
  logic signed [SHORT_W-1:0] head_ki_short;
  logic head_load;
  logic head_free;
  logic signed [TERM_W-1:0] load_ki;
  logic signed [TERM_W-1:0] load_kp;
  logic signed [TERM_W-1:0] shifted_ki;
  /* verilator lint_off UNUSEDSIGNAL */
  // The kp term stays below 2^33, so the top bit is not needed
  logic signed [TERM_W-1:0] shifted_kp;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [3:0] periods_made;
  logic need_error;
  logic integrate;
  logic [PERIOD_W-1:0] period_next;
  logic signed [INT_W-1:0] integrator;
  logic signed [SHORT_W-1:0] integrator_next;
  logic signed [INT_W-1:0] integrator_clamped;
  logic signed [INT_W-1:0] rate_queue[2];
  logic signed [INT_W-1:0] rate_taken;
  assign need_error = (periods_made == 4'(LOOP_DELAY));
  assign integrate = (state == RUN) && (period_count != 2'd2) && (!need_error || head_valid);
  assign head_free = !head_valid || (integrate && need_error);

  assign queue_pop = head_free && (queue_count != '0);
  assign head_load = head_free && ((queue_count != '0) || g6_valid);
  assign queue_push = g6_valid && !(head_free && queue_count == '0);
  assign load_ki = (queue_count != '0) ? queue_ki[queue_rd] : g6_ki;
  assign load_kp = (queue_count != '0) ? queue_kp[queue_rd] : g6_kp;
  assign shifted_ki = load_ki >>> ki_gain.shift;
  assign shifted_kp = load_kp >>> kp_gain.shift;

  // A ki term beyond 2^28 clamps the integrator whatever its value, so the
  // clamp path can use a short copy of the term
  logic signed [SHORT_W-1:0] short_ki;
  always_comb begin
    if (shifted_ki > TERM_W'(KI_LIMIT)) short_ki = KI_LIMIT;
    else if (shifted_ki < -TERM_W'(KI_LIMIT)) short_ki = -KI_LIMIT;
    else short_ki = SHORT_W'(shifted_ki);
  end

  assign integrator_next = SHORT_W'(integrator) - head_ki_short;
  always_comb begin
    if (integrator_next > SHORT_W'(INT_LIMIT)) integrator_clamped = INT_LIMIT;
    else if (integrator_next < -SHORT_W'(INT_LIMIT)) integrator_clamped = -INT_LIMIT;
    else integrator_clamped = INT_W'(integrator_next);
  end

  // The period has a floor of one sample, because a shorter one would put two
  // on-time instants, or two midpoints, on one sample. The gain terms stay
  // below 2^33, so their registers sign-extend.
  logic signed [PERIOD_W+1:0] period_sum;
  assign period_sum = ((PERIOD_W + 2)'(2) << FRAC_W) + (PERIOD_W + 2)'(integrator)
      - (PERIOD_W + 2)'(signed'(head_ki)) - (PERIOD_W + 2)'(signed'(head_kp));
  assign period_next = (period_sum < ((PERIOD_W + 2)'(1) << FRAC_W)) ? PERIOD_W'(1) << FRAC_W
      : PERIOD_W'(period_sum);

  logic period_take;
  assign period_take = fire_ontime;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        queue_ki[i] <= '0;
        queue_kp[i] <= '0;
      end
      head_valid <= 1'b0;
      head_ki <= '0;
      head_kp <= '0;
      head_ki_short <= '0;
      periods_made <= '0;
      integrator <= '0;
      period_queue[0] <= '0;
      period_queue[1] <= '0;
      rate_queue[0] <= '0;
      rate_queue[1] <= '0;
      rate_taken <= '0;
      period_count <= '0;
      period_rd <= 1'b0;
      period_wr <= 1'b0;
    end else if (state == IDLE) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      head_valid <= 1'b0;
      periods_made <= '0;
      integrator <= '0;
      rate_taken <= '0;
      period_count <= '0;
      period_rd <= 1'b0;
      period_wr <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_ki[queue_wr] <= g6_ki;
        queue_kp[queue_wr] <= g6_kp;
        queue_wr <= queue_wr + QUEUE_PTR_W'(1);
      end
      if (queue_pop) queue_rd <= queue_rd + QUEUE_PTR_W'(1);
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(queue_push) - (QUEUE_PTR_W + 1)'(queue_pop);

      if (head_free) head_valid <= head_load;
      if (head_load) begin
        head_ki <= PERIOD_W'(shifted_ki);
        head_kp <= PERIOD_W'(shifted_kp);
        head_ki_short <= short_ki;
      end

      // The first periods of a burst have no error yet
      if (integrate) begin
        if (!need_error) begin
          period_queue[period_wr] <= PERIOD_W'(integrator) + (PERIOD_W'(2) << FRAC_W);
          rate_queue[period_wr]   <= integrator;
        end else begin
          integrator <= integrator_clamped;
          period_queue[period_wr] <= period_next;
          rate_queue[period_wr] <= integrator_clamped;
        end
        period_wr <= ~period_wr;
        if (!need_error) periods_made <= periods_made + 4'd1;
      end

      // Periods are made up to two symbols ahead, and the last of them may
      // belong to instants past the end of the input. The integrator is
      // therefore kept with each period, and the rate reported at END is the
      // one of the last period an instant took.
      period_count <= period_count + 2'(integrate) - 2'(period_take);
      if (period_take) begin
        period_rd  <= ~period_rd;
        rate_taken <= rate_queue[period_rd];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------

  bdg_symbol_t fifo[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_wr;
  logic [FIFO_PTR_W-1:0] fifo_rd;
  logic fifo_pop;
  logic [FIFO_PTR_W:0] fifo_count_next;
  logic fifo_filled;
  bdg_symbol_t ontime_symbol;
  assign ontime_symbol.i = ontime_i;
  assign ontime_symbol.q = ontime_q;
  assign fifo_pop = out_link.valid && out_link.ready;
  assign out_link.valid = rst_n && fifo_filled;
  assign out_link.data = (out_link.DATA_W)'(fifo[fifo_rd]);
  assign out_link.burst_id = burst_id;
  assign fifo_count_next = fifo_count + (FIFO_PTR_W + 1)'(ontime_valid) - (FIFO_PTR_W + 1)'(fifo_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr <= '0;
      fifo_rd <= '0;
      fifo_count <= '0;
      fifo_filled <= 1'b0;
      inflight <= '0;
      for (int i = 0; i < FIFO_DEPTH; i++) fifo[i] <= '0;
    end else begin
      if (ontime_valid) begin
        fifo[fifo_wr] <= ontime_symbol;
        fifo_wr <= fifo_wr + FIFO_PTR_W'(1);
      end
      if (fifo_pop) fifo_rd <= fifo_rd + FIFO_PTR_W'(1);
      fifo_count <= fifo_count_next;
      fifo_filled <= fifo_count_next != '0;
      inflight <= inflight + 5'(fire_ontime) - 5'(ontime_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  always_comb begin
    state_next = state;
    case (state)
      IDLE: if (desc_fire) state_next = START_OUT;
      START_OUT: if (out_link.desc_ready) state_next = start_desc.skip ? SKIP_WAIT : RUN;
      RUN: if (end_seen && !accept) state_next = DRAIN;
      DRAIN: if (inflight == '0 && fifo_count == '0) state_next = END_OUT;
      END_OUT, SKIP_END: if (out_link.desc_ready) state_next = IDLE;
      SKIP_WAIT: if (desc_fire) state_next = SKIP_END;
      default: state_next = IDLE;
    endcase
  end

  // Descriptor output
  // desc_valid and the END select are decoded from the next state into
  // registers, so the 918 descriptor bits leave through one mux. rst_n gates
  // desc_valid only, because no descriptor is presented while it is low.
  logic desc_out_valid;
  logic desc_out_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_out_valid <= 1'b0;
      desc_out_end   <= 1'b0;
    end else begin
      desc_out_valid <= state_next inside {START_OUT, END_OUT, SKIP_END};
      desc_out_end   <= state_next inside {END_OUT, SKIP_END};
    end
  end

  assign out_link.desc_valid = rst_n && desc_out_valid;
  assign out_link.desc = desc_out_end ? end_desc : start_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      start_desc <= '0;
      end_desc <= '0;
      end_seen <= 1'b0;
      burst_id <= '0;
      remainder <= '0;
      mid_wait <= '0;
      mid_pending_mu <= '0;
    end else begin
      state <= state_next;

      if (desc_fire && state == RUN) begin
        end_seen <= 1'b1;
        end_desc <= in_link.desc;
      end

      if (accept) begin
        if (mid_pending) mid_wait <= mid_wait - 3'd1;
        if (fire_ontime) begin
          remainder <= remainder - (NCO_W'(1) << FRAC_W) + NCO_W'(period);
          if (!mid_now) begin
            mid_wait <= 3'(mid_sum[NCO_W-1:FRAC_W]);
            mid_pending_mu <= 16'(mid_sum[FRAC_W-1:FRAC_W-16]);
          end
        end else begin
          remainder <= remainder - (NCO_W'(1) << FRAC_W);
        end
      end

      case (state)
        IDLE: begin
          end_seen <= 1'b0;
          mid_wait <= '0;
          if (desc_fire) begin
            start_desc <= in_link.desc;
            burst_id <= in_link.desc.burst_id;
            remainder <= (NCO_W'(10) << FRAC_W) + (NCO_W'(in_link.desc.acq.index_frac) << (FRAC_W - 8));
          end
        end

        DRAIN: begin
          if (inflight == '0 && fifo_count == '0) end_desc.res.tim_rate <= rate_taken;
        end

        SKIP_WAIT: begin
          if (desc_fire) begin
            end_desc <= in_link.desc;
            end_desc.res.tim_rate <= '0;
          end
        end

        default: ;
      endcase
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The replay's burst id is carried by the descriptors
  logic unused_id;
  assign unused_id = ^in_link.burst_id;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
