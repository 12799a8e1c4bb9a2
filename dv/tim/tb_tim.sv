// Symbol timing unit testbench
module tb_tim;
  import bdg_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam real PI = 3.14159265358979;
  localparam real AMPLITUDE = 1000.0;
  localparam real RAIL_SCALE = 6.0;
  localparam real ROLLOFF = 0.35;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  task automatic drive_tick();
    @(posedge clk);
    #1;
  endtask

  bdg_link_if #(.DATA_W($bits(bdg_sample_t))) in_link ();
  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) out_link ();
  bdg_cfg_if cfg ();

  bdg_tim dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_link (in_link),
      .out_link(out_link),
      .cfg     (cfg)
  );

  string test_name;
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  bdg_cfg_t cfg_value;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom() + 1.0) / 4294967297.0;
    u2 = $urandom() / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Raised-cosine pulse, time in symbols
  function automatic real raised_cosine(real t);
    real x = 2.0 * ROLLOFF * t;
    real sinc = (t == 0.0) ? 1.0 : $sin(PI * t) / (PI * t);
    if (x > 0.999 && x < 1.001 || x < -0.999 && x > -1.001) return (PI / 4.0) * sinc;
    return sinc * $cos(PI * ROLLOFF * t) / (1.0 - x * x);
  endfunction

  // ---------------------------------------------------------------------------
  // Burst generator
  // ---------------------------------------------------------------------------

  int preamble_len = 256;
  int symbols = 1200;
  real rate_error_ppm;
  real seed_error;  // samples between the seeded and the true first instant
  real esn0_db = 25.0;
  int index_frac;
  int burst_id = 0;
  real sym_i[$];
  real sym_q[$];
  int in_i[$];
  int in_q[$];
  real period_true;

  function automatic void generate_burst();
    logic [23:0] lfsr = cfg_value.pre_seed;
    real t0, t, v_i, v_q, sigma;
    int samples;
    sym_i.delete();
    sym_q.delete();
    in_i.delete();
    in_q.delete();
    for (int k = 0; k < symbols; k++) begin
      if (k < preamble_len) begin
        sym_i.push_back(lfsr[0] ? -1.0 : 1.0);
        sym_q.push_back(0.0);
        lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
      end else begin
        sym_i.push_back((($urandom() & 1) ? -1.0 : 1.0) / $sqrt(2.0));
        sym_q.push_back((($urandom() & 1) ? -1.0 : 1.0) / $sqrt(2.0));
      end
    end
    // A faster symbol rate gives a shorter period in samples
    period_true = 2.0 / (1.0 + rate_error_ppm * 1.0e-6);
    t0 = 8.0 + index_frac / 256.0 + seed_error;
    sigma = AMPLITUDE / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
    samples = $rtoi(t0 + symbols * period_true) + 4;
    for (int n = 0; n < samples; n++) begin
      int center = $rtoi((n - t0) / period_true);
      v_i = 0.0;
      v_q = 0.0;
      for (int k = center - 10; k <= center + 10; k++) begin
        if (k >= 0 && k < symbols) begin
          t = (n - t0) / period_true - k;
          v_i += sym_i[k] * raised_cosine(t);
          v_q += sym_q[k] * raised_cosine(t);
        end
      end
      in_i.push_back($rtoi(AMPLITUDE * v_i + sigma * gauss()));
      in_q.push_back($rtoi(AMPLITUDE * v_q + sigma * gauss()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver, sink and monitor
  // ---------------------------------------------------------------------------

  int valid_pct = 100;
  int ready_pct = 100;
  bdg_desc_t start_desc;

  always begin
    drive_tick();
    out_link.ready = ($urandom_range(0, 99) < ready_pct);
    out_link.desc_ready = ($urandom_range(0, 99) < ready_pct);
  end

  task automatic send_desc(bdg_desc_t d);
    in_link.desc = d;
    in_link.desc_valid = 1'b1;
    #1;
    while (!in_link.desc_ready) begin
      drive_tick();
      #1;
    end
    drive_tick();
    in_link.desc_valid = 1'b0;
  endtask

  task automatic drive_burst(bit skip);
    bdg_sample_t s;
    start_desc.kind = DESC_START;
    start_desc.burst_id = 8'(burst_id);
    start_desc.skip = skip;
    start_desc.acq.index_frac = 8'(index_frac);
    send_desc(start_desc);
    if (!skip) begin
      for (int n = 0; n < in_i.size(); n++) begin
        while ($urandom_range(0, 99) >= valid_pct) drive_tick();
        s.i = 12'(in_i[n]);
        s.q = 12'(in_q[n]);
        in_link.data = s;
        in_link.burst_id = 8'(burst_id);
        in_link.valid = 1'b1;
        #1;
        while (!in_link.ready) begin
          drive_tick();
          #1;
        end
        drive_tick();
        in_link.valid = 1'b0;
      end
    end
    start_desc.kind = DESC_END;
    send_desc(start_desc);
  endtask

  real out_i[$];
  real out_q[$];
  bdg_desc_t end_desc;
  int ends = 0;
  int starts = 0;
  int in_count = 0;
  int in_first = 0;
  int in_last = 0;

  always begin
    @(posedge clk);
    #2;
    if (rst_n) begin
      if (in_link.valid && in_link.ready) begin
        if (in_count == 0) in_first = cycle;
        in_last = cycle;
        in_count++;
      end
      if (out_link.valid && out_link.ready) begin
        bdg_symbol_t s;
        s = out_link.data;
        out_i.push_back(real'($signed(s.i)));
        out_q.push_back(real'($signed(s.q)));
      end
      if (out_link.desc_valid && out_link.desc_ready) begin
        if (out_link.desc.kind == DESC_START) starts++;
        else begin
          ends++;
          end_desc = out_link.desc;
        end
      end
    end
  end

  // Outputs of the unit's midpoint interpolator
  int mid_seen_i[$];
  int mid_seen_q[$];

  always begin
    @(posedge clk);
    #2;
    if (rst_n && dut.mid_valid) begin
      mid_seen_i.push_back(int'($signed(dut.mid_i)));
      mid_seen_q.push_back(int'($signed(dut.mid_q)));
    end
  end

  // Loop model results
  localparam longint ONE = 64'sd1 << 32;
  localparam longint INT_LIMIT = 64'sd1 << 26;

  real model_i[$];
  real model_q[$];
  bit model_exact[$];
  longint model_rate;
  longint model_rate_tol;
  longint model_rate_worst;
  longint model_error[$];
  int model_far_midpoints;
  int model_farthest;

  // Per symbol: accepted sample of the on-time instant, r there, I_k and floor(s)
  int model_sample[$];
  longint model_r[$];
  longint model_integ[$];
  longint model_excess[$];
  bit model_held[$];
  int model_ahead[$];

  // Detector error of each symbol, linearized in the instants of its
  // samples, and the bound on the error the design's rounding may add
  real slope_now[$];
  real slope_prev[$];
  real slope_period[$];
  real error_bound[$];

  // Per midpoint between symbols k and k+1: its value, the sample it is due
  // on and whether its mu is 0
  real model_mid_i[$];
  real model_mid_q[$];
  bit model_mid_exact[$];
  int model_mid_sample[$];

  // On-time symbols whose sample also carries the midpoints on both sides
  int model_three[$];

  // Periods before the floor of one sample, and the on-time symbols whose
  // sample would carry three instants with those periods
  longint model_raw_period[$];
  int model_unfloored_three[$];

  // On-time symbols whose period before the floor would put the next on-time
  // instant on their own sample: 0 <= r + P < 1
  int model_unfloored_two[$];

  // Every detector output so far is the one the design must compute, so the
  // NCO and the integrator match the design's exactly
  bit model_timing_exact;
  bit model_wrapped;

  // ---------------------------------------------------------------------------
  // Checks against the transmitted symbols
  // ---------------------------------------------------------------------------

  task automatic run_and_check(string label, int settle);
    real err, worst, sum_sq, rms, expected_rate, seen_rate;
    int counted, expect_count, bad;
    out_i.delete();
    out_q.delete();
    starts = 0;
    ends   = 0;
    generate_burst();
    drive_burst(1'b0);
    while (ends == 0) drive_tick();
    check(starts == 1, {label, ": one START"});
    // Instants whose taps lie inside the input: t_k + 2 <= last sample
    expect_count = $rtoi((in_i.size() - 3 - 8.0 - index_frac / 256.0) / period_true) + 1;
    check(out_i.size() >= expect_count - 2 && out_i.size() <= expect_count + 2, $sformatf(
          "%s: %0d symbols out, expected about %0d", label, out_i.size(), expect_count));
    worst = 0.0;
    sum_sq = 0.0;
    counted = 0;
    bad = 0;
    for (int k = settle; k < out_i.size() && k < symbols - 4; k++) begin
      real d_i = out_i[k] / (RAIL_SCALE * AMPLITUDE) - sym_i[k];
      real d_q = out_q[k] / (RAIL_SCALE * AMPLITUDE) - sym_q[k];
      err = $sqrt(d_i * d_i + d_q * d_q);
      if (err > worst) worst = err;
      sum_sq += err * err;
      counted++;
      checks++;
      if (err > 0.4) bad++;
    end
    rms = $sqrt(sum_sq / (counted > 0 ? counted : 1));
    if ($test$plusargs("WINDOWS"))
      for (int w = 0; w + 100 <= out_i.size() && w + 100 <= symbols; w += 100) begin
        real acc = 0.0;
        for (int k = w; k < w + 100; k++)
        acc += (out_i[k] / (RAIL_SCALE * AMPLITUDE) - sym_i[k]) ** 2 + (out_q[k] / (RAIL_SCALE * AMPLITUDE) - sym_q[k]) ** 2;
        $display("window %0d rms %.4f", w, $sqrt(acc / 100.0));
      end
    if ($test$plusargs("SHOW"))
      for (int k = 0; k < 12; k++)
        $display(
            "k %0d out %.3f %.3f sym %.3f %.3f",
            k,
            out_i[k] / (RAIL_SCALE * AMPLITUDE),
            out_q[k] / (RAIL_SCALE * AMPLITUDE),
            sym_i[k],
            sym_q[k]
        );
    if (bad != 0)
      fail($sformatf(
           "%s: %0d symbols with error vector beyond 0.4 (a slipped symbol gives about 1.4) (worst %.3f)",
           label,
           bad,
           worst
           ));
    check(rms < 0.08, $sformatf("%s: RMS error vector %.4f", label, rms));
    expected_rate = (period_true - 2.0) * (2.0 ** 32);
    seen_rate = real'(end_desc.res.tim_rate);
    // The integrator carries the loop's jitter, about 0.0002 samples here
    check(
        seen_rate > expected_rate - (2.0 ** 32) * 4.0e-4 && seen_rate < expected_rate + (2.0 ** 32) * 4.0e-4,
        $sformatf(
        "%s: tim_rate %0d, expected about %0d", label, end_desc.res.tim_rate, $rtoi(expected_rate)
        ));
    check(end_desc.res.slips == 8'd5, {label, ": END fields of other units kept"});
    run_model();
    check_model_rate(label);
    $display("%s: %0d symbols, RMS error vector %.4f, worst %.4f, tim_rate %0d (expected %0d)",
             label, out_i.size(), rms, worst, end_desc.res.tim_rate, $rtoi(expected_rate));
    $display(
        "%s: model tim_rate %0d within %0d (worst case %0d), %0d midpoints 2 or more samples ahead",
        label, model_rate, model_rate_tol, model_rate_worst, model_far_midpoints);
    burst_id++;
  endtask

  function automatic bdg_gain_t gain_of(real value);
    bdg_gain_t g;
    int shift = 0;
    if (value > 65535.0) $fatal(1, "gain %f does not fit the gain format", value);
    while (value * (2.0 ** (shift + 1)) < 65535.0 && shift < 62) shift++;
    g.mant  = 16'($rtoi(value * (2.0 ** shift)));
    g.shift = 6'(shift);
    return g;
  endfunction


  // ---------------------------------------------------------------------------
  // Loop model from the specification, run on the driven samples
  // ---------------------------------------------------------------------------

  function automatic real input_rail(int n, bit q_rail);
    if (n < 0 || n >= in_i.size()) return 0.0;
    return q_rail ? real'(in_q[n]) : real'(in_i[n]);
  endfunction

  // Six times the cubic Lagrange value at base + mu, unrounded
  function automatic real interpolate(int base, int mu16, bit q_rail);
    real xm = input_rail(base - 1, q_rail);
    real x0 = input_rail(base, q_rail);
    real x1 = input_rail(base + 1, q_rail);
    real x2 = input_rail(base + 2, q_rail);
    real mu = mu16 / 65536.0;
    real c3 = -xm + 3.0 * x0 - 3.0 * x1 + x2;
    real c2 = 3.0 * xm - 6.0 * x0 + 3.0 * x1;
    real c1 = -2.0 * xm - 3.0 * x0 + 6.0 * x1 - x2;
    return 6.0 * x0 + ((c3 * mu + c2) * mu + c1) * mu;
  endfunction

  // A value whose four taps are zero on both rails is exactly zero at any mu, in the design
  // as in the model
  function automatic bit zero_taps(int base);
    for (int n = base - 1; n <= base + 2; n++)
    if (input_rail(n, 1'b0) != 0.0 || input_rail(n, 1'b1) != 0.0) return 1'b0;
    return 1'b1;
  endfunction

  // Slope of the same value per sample
  function automatic real interpolate_slope(int base, int mu16, bit q_rail);
    real xm = input_rail(base - 1, q_rail);
    real x0 = input_rail(base, q_rail);
    real x1 = input_rail(base + 1, q_rail);
    real x2 = input_rail(base + 2, q_rail);
    real mu = mu16 / 65536.0;
    real c3 = -xm + 3.0 * x0 - 3.0 * x1 + x2;
    real c2 = 3.0 * xm - 6.0 * x0 + 3.0 * x1;
    real c1 = -2.0 * xm - 3.0 * x0 + 6.0 * x1 - x2;
    return (3.0 * c3 * mu + 2.0 * c2) * mu + c1;
  endfunction

  function automatic longint rail_round(real value);
    longint r = longint'($floor(value + 0.5));
    if (r > 32767) return 32767;
    if (r < -32768) return -32768;
    return r;
  endfunction

  function automatic longint gain_term(longint e, bdg_gain_t g);
    return (e * longint'(g.mant)) >>> g.shift;
  endfunction

  function automatic void run_model(bit with_tolerance = 1'b1, int sample_limit = 0);
    longint r = (64'sd10 << 32) + (longint'(index_frac) << 24);
    int samples = (sample_limit > 0 && sample_limit < in_i.size()) ? sample_limit : in_i.size();
    bit timing_exact = 1'b1;
    longint y_low_i[$], y_high_i[$], y_low_q[$], y_high_q[$];
    longint m_low_i[$], m_high_i[$], m_low_q[$], m_high_q[$];
    longint integ = 0;
    longint u, period, s;
    logic [23:0] lfsr = cfg_value.pre_seed;
    bit bit_now, bit_prev;
    bit diverged = 1'b0;
    longint y_i[$], y_q[$], m_i[$], m_q[$];
    real y_slope_i[$], y_slope_q[$], m_slope_i[$], m_slope_q[$];
    bit y_exact[$], m_exact[$], y_zero[$], m_zero[$];
    int k = 0;
    int np = start_desc.prof.acq.preamble_len;
    model_i.delete();
    model_q.delete();
    model_exact.delete();
    model_error.delete();
    slope_now.delete();
    slope_prev.delete();
    slope_period.delete();
    error_bound.delete();
    model_far_midpoints = 0;
    model_farthest = 0;
    model_sample.delete();
    model_r.delete();
    model_integ.delete();
    model_excess.delete();
    model_ahead.delete();
    model_mid_i.delete();
    model_mid_q.delete();
    model_mid_exact.delete();
    model_mid_sample.delete();
    model_three.delete();
    model_raw_period.delete();
    model_unfloored_three.delete();
    model_unfloored_two.delete();
    model_wrapped = 1'b0;
    // Midpoint before symbol 0 is never used
    m_i.push_back(0);
    m_q.push_back(0);
    m_low_i.push_back(0);
    m_high_i.push_back(0);
    m_low_q.push_back(0);
    m_high_q.push_back(0);
    m_slope_i.push_back(0.0);
    m_slope_q.push_back(0.0);
    m_exact.push_back(1'b1);
    m_zero.push_back(1'b1);
    for (int n = 0; n < samples; n++) begin
      if (r < ONE) begin
        int mu16 = int'((r >> 16) & 64'hffff);
        real v_i = interpolate(n - 2, mu16, 1'b0);
        real v_q = interpolate(n - 2, mu16, 1'b1);
        longint e = 0;
        longint e_late;
        real now = 0.0, prev = 0.0, half_period = 0.0, bound = 0.0;
        model_i.push_back(v_i);
        model_q.push_back(v_q);
        model_exact.push_back(mu16 == 0);
        model_sample.push_back(n);
        model_r.push_back(r);
        y_i.push_back(rail_round(v_i));
        y_q.push_back(rail_round(v_q));
        y_slope_i.push_back(interpolate_slope(n - 2, mu16, 1'b0));
        y_slope_q.push_back(interpolate_slope(n - 2, mu16, 1'b1));
        y_exact.push_back(mu16 == 0);
        y_zero.push_back(zero_taps(n - 2));
        y_low_i.push_back(span_low(v_i, mu16 == 0 || rail_zero(n - 2, 1'b0)));
        y_high_i.push_back(span_high(v_i, mu16 == 0 || rail_zero(n - 2, 1'b0)));
        y_low_q.push_back(span_low(v_q, mu16 == 0 || rail_zero(n - 2, 1'b1)));
        y_high_q.push_back(span_high(v_q, mu16 == 0 || rail_zero(n - 2, 1'b1)));

        // Gardner error, gated over the preamble
        bit_now = lfsr[0];
        if (k < np) lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
        if (k >= 1 && (k >= np || bit_now != bit_prev)) begin
          longint d_i = y_i[k] - y_i[k-1];
          longint d_q = y_q[k] - y_q[k-1];
          longint low = 0, high = 0;
          bit fixed;
          e = (m_i[k] * d_i + m_q[k] * d_q) >>> 12;
          if (e > 131071) e = 131071;
          if (e < -131071) e = -131071;

          // While the timing is exact, an error whose range of design values
          // floors and clamps to one number is exact too
          product_range(m_low_i[k], m_high_i[k], y_low_i[k] - y_high_i[k-1],
                        y_high_i[k] - y_low_i[k-1], low, high);
          product_range(m_low_q[k], m_high_q[k], y_low_q[k] - y_high_q[k-1],
                        y_high_q[k] - y_low_q[k-1], low, high);
          fixed = timing_exact && error_clamp(low >>> 12) == error_clamp(high >>> 12);
          if (!fixed) timing_exact = 1'b0;

          // Error per 2^-32 samples of shift in each instant
          now = (m_i[k] * y_slope_i[k] + m_q[k] * y_slope_q[k]) / 4096.0 / real'(ONE);
          half_period = (m_slope_i[k] * d_i + m_slope_q[k] * d_q) / 4096.0 / real'(ONE);
          prev = half_period - (m_i[k] * y_slope_i[k-1] + m_q[k] * y_slope_q[k-1]) / 4096.0 / real'(ONE);
          half_period = half_period / 2.0;

          // The design and the model part at the first inexact value. From
          // then on every value may be 1 LSB off the formula, the model's
          // rounding another half LSB, and the quantized mu one step.
          if (!(y_exact[k] && y_exact[k-1] && m_exact[k])) diverged = 1'b1;
          if (diverged && !fixed && !(y_zero[k] && y_zero[k-1] && m_zero[k]))
            bound = (rail_error_bound(
                m_i[k], d_i, y_slope_i[k], y_slope_i[k-1], m_slope_i[k]
            ) + rail_error_bound(
                m_q[k], d_q, y_slope_q[k], y_slope_q[k-1], m_slope_q[k]
            )) / 4096.0 + 1.0;
        end
        bit_prev = bit_now;
        model_error.push_back(e);
        slope_now.push_back(now);
        slope_prev.push_back(prev);
        slope_period.push_back(half_period);
        error_bound.push_back(bound);

        // Period of symbol k from the error of symbol k-8
        e_late = (k >= 8) ? model_error[k-8] : 0;
        u = integ - gain_term(e_late, start_desc.prof.tim.ki);
        integ = (u > INT_LIMIT) ? INT_LIMIT : (u < -INT_LIMIT) ? -INT_LIMIT : u;
        model_integ.push_back(integ);
        model_excess.push_back(
            (u > INT_LIMIT) ? u - INT_LIMIT : (u < -INT_LIMIT) ? -INT_LIMIT - u : 0);
        period = (64'sd2 << 32) + u - gain_term(e_late, start_desc.prof.tim.kp);

        // Floor of one sample
        model_raw_period.push_back(period);
        if (r + period >= 0 && r + period < ONE) model_unfloored_two.push_back(k);
        if (period < ONE) period = ONE;

        // Midpoint to the next symbol, floor(s) samples after this one.
        // Halving the period drops its last bit, which can never change
        // floor(s) or the top 16 fraction bits of s.
        s = r + (period >>> 1);
        begin
          int  ahead = int'(s >>> 32);
          int  mu_mid = int'((s >> 16) & 64'hffff);
          real mid_i = interpolate(n - 2 + ahead, mu_mid, 1'b0);
          real mid_q = interpolate(n - 2 + ahead, mu_mid, 1'b1);
          m_i.push_back(rail_round(mid_i));
          m_q.push_back(rail_round(mid_q));
          m_low_i.push_back(span_low(mid_i, mu_mid == 0 || rail_zero(n - 2 + ahead, 1'b0)));
          m_high_i.push_back(span_high(mid_i, mu_mid == 0 || rail_zero(n - 2 + ahead, 1'b0)));
          m_low_q.push_back(span_low(mid_q, mu_mid == 0 || rail_zero(n - 2 + ahead, 1'b1)));
          m_high_q.push_back(span_high(mid_q, mu_mid == 0 || rail_zero(n - 2 + ahead, 1'b1)));
          model_mid_i.push_back(mid_i);
          model_mid_q.push_back(mid_q);
          model_mid_exact.push_back(mu_mid == 0);
          model_mid_sample.push_back(n + ahead);
          m_slope_i.push_back(interpolate_slope(n - 2 + ahead, mu_mid, 1'b0));
          m_slope_q.push_back(interpolate_slope(n - 2 + ahead, mu_mid, 1'b1));
          m_exact.push_back(mu_mid == 0);
          m_zero.push_back(zero_taps(n - 2 + ahead));
          model_ahead.push_back(ahead);
          if (ahead >= 2) model_far_midpoints++;
          if (ahead > model_farthest) model_farthest = ahead;
        end
        r = r - ONE + period;
        if (r < 0) model_wrapped = 1'b1;
        k++;
      end else begin
        r = r - ONE;
      end
    end
    model_rate = integ;
    model_timing_exact = timing_exact;

    // The midpoint between k-1 and k is due on the sample of on-time k, and s of k is below 1
    for (int j = 1; j < model_sample.size(); j++)
    if (model_mid_sample[j-1] == model_sample[j] && model_ahead[j] == 0) model_three.push_back(j);

    for (int j = 1; j < model_raw_period.size(); j++) begin
      longint first = model_raw_period[j-1];
      longint second = model_raw_period[j];
      longint reach = model_r[j-1] + first;
      longint mid_reach = model_r[j-1] + (first >>> 1);
      if (first < ONE && second < ONE && reach >= ONE && (mid_reach >>> 32) == (reach >>> 32) &&
          (reach & (ONE - 1)) + (second >>> 1) < ONE)
        model_unfloored_three.push_back(j);
    end

    if (with_tolerance) rate_tolerance();
  endfunction

  function automatic bit rail_zero(int base, bit q_rail);
    for (int n = base - 1; n <= base + 2; n++) if (input_rail(n, q_rail) != 0.0) return 1'b0;
    return 1'b1;
  endfunction

  // Lowest and highest value the design may give for a formula value: within
  // 1 LSB, and exact at mu = 0 or where the rail's four taps are zero
  function automatic longint span_low(real value, bit exact);
    longint low = exact ? rail_round(value) : longint'($ceil(value - 1.0));
    return (low < -32768) ? -32768 : (low > 32767) ? 32767 : low;
  endfunction

  function automatic longint span_high(real value, bit exact);
    longint high = exact ? rail_round(value) : longint'($floor(value + 1.0));
    return (high < -32768) ? -32768 : (high > 32767) ? 32767 : high;
  endfunction

  // Adds the range of one rail's m d to low and high
  function automatic void product_range(longint m_low, longint m_high, longint d_low,
                                        longint d_high, inout longint low, inout longint high);
    longint corner[4];
    longint least, most;
    corner[0] = m_low * d_low;
    corner[1] = m_low * d_high;
    corner[2] = m_high * d_low;
    corner[3] = m_high * d_high;
    least = corner[0];
    most = corner[0];
    for (int c = 1; c < 4; c++) begin
      if (corner[c] < least) least = corner[c];
      if (corner[c] > most) most = corner[c];
    end
    low += least;
    high += most;
  endfunction

  function automatic longint error_clamp(longint e);
    return (e > 131071) ? 131071 : (e < -131071) ? -131071 : e;
  endfunction

  // Bound on m d - m' d' of one rail for the values' error bounds above
  function automatic real rail_error_bound(longint midpoint, longint step, real slope_now,
                                           real slope_prev, real slope_mid);
    real step_error = 3.0 + (absolute(slope_now) + absolute(slope_prev)) / 65536.0;
    real mid_error = 1.5 + absolute(slope_mid) / 65536.0;
    real midpoint_size = absolute(real'(midpoint));
    real step_size = absolute(real'(step));
    return midpoint_size * step_error + step_size * mid_error + mid_error * step_error;
  endfunction

  // Change of the last integrator after a unit step into the integrator or
  // into the period of symbol first, through the loop linearized along the
  // model's trajectory. Where the model's integrator is held at its limit the
  // step leaves the integrator, but not the period of that symbol. The change
  // of u at every symbol goes to reach.
  function automatic real loop_response(int first, bit into_period, real ki, real kp,
                                        ref real reach[$]);
    real late_error[8] = '{default: 0.0};
    real d_integ = 0.0, d_period = 0.0, d_u = 0.0;
    real d_time = 0.0, d_time_prev = 0.0, d_period_prev = 0.0;
    reach.delete();
    for (int k = 0; k < first; k++) reach.push_back(0.0);
    for (int k = first; k < slope_now.size(); k++) begin
      real d_error = slope_now[k] * d_time + slope_prev[k] * d_time_prev + slope_period[k] * d_period_prev;
      real late = late_error[k%8];
      late_error[k%8] = d_error;
      d_u = d_integ - ki * late;
      if (k == first && !into_period) d_u += 1.0;
      reach.push_back(d_u);
      d_integ  = model_held[k] ? 0.0 : d_u;
      d_period = d_u - kp * late;
      if (k == first && into_period) d_period += 1.0;
      d_time_prev   = d_time;
      d_period_prev = d_period;
      d_time += d_period;
    end
    return d_integ;
  endfunction

  // The error of symbol j reaches the loop at symbol j + 8 through both gain
  // terms, each of which may also floor the other way by one unit. Its share
  // of I_K is the bound times the loop's response, which counts an error the
  // loop has since pulled back only by what is left of it. The plain sum of
  // the shares is the worst case and lies far above a fault of one or two
  // loop steps, so the check treats the errors as independent and spread
  // evenly over their bounds and allows six standard deviations of their sum.
  // A symbol counts as held at the integrator's limit only where the model's
  // u passes the limit by more than the worst case of the shares there, and
  // the tolerance is worked out again until the held symbols settle.
  function automatic void rate_tolerance();
    real ki = real'(start_desc.prof.tim.ki.mant) / (2.0 ** start_desc.prof.tim.ki.shift);
    real kp = real'(start_desc.prof.tim.kp.mant) / (2.0 ** start_desc.prof.tim.kp.shift);
    real worst, variance;
    real reach_worst[$];
    real via_integ_reach[$];
    real via_period_reach[$];
    bit settled = 1'b0;
    model_held.delete();
    foreach (model_excess[k]) model_held.push_back(model_excess[k] > 0);
    for (int pass = 0; pass < 8 && !settled; pass++) begin
      worst = 0.0;
      variance = 0.0;
      reach_worst.delete();
      foreach (model_excess[k]) reach_worst.push_back(0.0);
      for (int j = 1; j + 8 < slope_now.size(); j++) begin
        if (error_bound[j] > 0.0) begin
          real via_integ = loop_response(j + 8, 1'b0, ki, kp, via_integ_reach);
          real via_period = loop_response(j + 8, 1'b1, ki, kp, via_period_reach);
          real gain = absolute(ki * via_integ + kp * via_period);
          real floors = absolute(via_integ) + absolute(via_period);
          real share = error_bound[j] * gain + floors;
          worst += share;
          variance += share * share / 3.0;
          for (int k = j + 8; k < reach_worst.size(); k++) begin
            real reach_gain = absolute(ki * via_integ_reach[k] + kp * via_period_reach[k]);
            real reach_floors = absolute(via_integ_reach[k]) + absolute(via_period_reach[k]);
            reach_worst[k] += error_bound[j] * reach_gain + reach_floors;
          end
        end
      end
      settled = 1'b1;
      foreach (model_held[k])
      if (model_held[k] && real'(model_excess[k]) <= reach_worst[k]) begin
        model_held[k] = 1'b0;
        settled = 1'b0;
      end
    end
    model_rate_worst = longint'($ceil(worst));
    model_rate_tol   = longint'($ceil(6.0 * $sqrt(variance)));
    if (model_rate_tol > model_rate_worst) model_rate_tol = model_rate_worst;
    if (!settled) model_rate_tol = 2 * INT_LIMIT;

    // The linearized loop does not model the period's floor
    foreach (model_raw_period[k])
    if (model_raw_period[k] < ONE && model_rate_worst > 0) model_rate_tol = 2 * INT_LIMIT;
  endfunction

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Output symbols within 1 LSB of the model (exact at mu = 0) and tim_rate
  // within the spread that those LSBs leave in the model's last integrator
  task automatic run_against_model(string label);
    int bad = 0;
    out_i.delete();
    out_q.delete();
    starts = 0;
    ends   = 0;
    drive_burst(1'b0);
    while (ends == 0) drive_tick();
    run_model();
    check(starts == 1, {label, ": one START"});
    check(out_i.size() == model_i.size(), $sformatf(
          "%s: %0d symbols out, expected %0d", label, out_i.size(), model_i.size()));
    for (int k = 0; k < out_i.size() && k < model_i.size(); k++) begin
      real limit = model_exact[k] ? 0.0 : 1.0;
      real d_i = out_i[k] - model_i[k];
      real d_q = out_q[k] - model_q[k];
      checks++;
      if (d_i > limit || d_i < -limit || d_q > limit || d_q < -limit) begin
        if (bad < 5)
          fail($sformatf(
               "%s: symbol %0d is (%0.0f, %0.0f), expected (%0.2f, %0.2f)",
               label,
               k,
               out_i[k],
               out_q[k],
               model_i[k],
               model_q[k]
               ));
        bad++;
      end
    end
    if (bad > 5) fail($sformatf("%s: %0d symbols off the model in all", label, bad));
    check_model_rate(label);
    $display("%s: %0d symbols, tim_rate %0d, model %0d within %0d (worst case %0d)", label,
             out_i.size(), end_desc.res.tim_rate, model_rate, model_rate_tol, model_rate_worst);
    $display("%s: %0d midpoints 2 or more samples ahead, farthest %0d", label, model_far_midpoints,
             model_farthest);
    burst_id++;
  endtask

  task automatic check_model_rate(string label);
    check(model_rate_tol < INT_LIMIT, $sformatf(
          "%s: tim_rate tolerance %0d is not below the integrator's limit %0d, so it cannot fail",
          label,
          model_rate_tol,
          INT_LIMIT
          ));
    check(
        longint'(end_desc.res.tim_rate) >= model_rate - model_rate_tol &&
        longint'(end_desc.res.tim_rate) <= model_rate + model_rate_tol,
        $sformatf(
        "%s: tim_rate %0d, model %0d within %0d",
        label,
        end_desc.res.tim_rate,
        model_rate,
        model_rate_tol
        ));
  endtask

  // Samples zero but for the listed ones
  task automatic clear_input(int length);
    in_i.delete();
    in_q.delete();
    for (int n = 0; n < length; n++) begin
      in_i.push_back(0);
      in_q.push_back(0);
    end
  endtask

  // A late error of nearly full scale at symbol kick stretches the period of
  // symbol kick + 8 past 4 samples, so its midpoint lies 2 samples ahead at
  // r = 0 and 3 samples ahead at r = 255/256. The ramp after that symbol
  // makes the midpoint's detector output, and so the last integrator, depend
  // on which sample the midpoint is taken from.
  task automatic long_period_case(string label, int frac, int ahead);
    int kick = preamble_len + 20;
    int late = kick + 8;
    int shift = (frac > 127) ? 1 : 0;
    int base = 8 + 2 * late + shift;
    index_frac = frac;
    clear_input(2 * late + 80);

    // Kick, on both rails
    in_i[6+2*kick+shift] = 2047;
    in_i[7+2*kick+shift] = 2047;
    in_i[8+2*kick+shift] = -2048;
    in_q[6+2*kick+shift] = 1450;
    in_q[7+2*kick+shift] = 2047;
    in_q[8+2*kick+shift] = -1450;

    // Ramp around the stretched period
    in_i[base+1] = -800;
    in_i[base+2] = 900;
    in_i[base+3] = 700;
    in_i[base+4] = 500;
    in_i[base+5] = 300;

    run_model();
    check(model_error[kick] < -100_000 && model_error[kick] > -131_071, $sformatf(
          "%s: kick error %0d, wanted between -100,000 and -131,071", label, model_error[kick]));
    check(model_farthest == ahead, $sformatf(
          "%s: farthest midpoint %0d samples ahead, wanted %0d", label, model_farthest, ahead));
    check(model_error[late+1] != 0, {label, ": midpoint after the long period reaches the loop"});
    check(model_rate > -INT_LIMIT && model_rate < INT_LIMIT, $sformatf(
          "%s: model integrator %0d ends at its limit", label, model_rate));
    run_against_model(label);
  endtask

  // Full-scale step on both rails around the instant of symbol k - 1: high through sample
  // instant + high_end, low for the two samples after. The samples sit near the instants of
  // symbols k - 1 and k and their midpoint, so e_k is large and negative.
  task automatic place_step(int k, int high_end);
    int base = model_sample[k-1] - 2;
    for (int n = base - 1; n <= base + high_end + 2; n++) begin
      in_i[n] = (n <= base + high_end) ? 2047 : -2048;
      in_q[n] = in_i[n];
    end
  endtask

  // Symbol k starts a run of at least three preamble bits after a run of at least three, so the
  // data-aided detector keeps e_k and forces e_k-2, e_k-1, e_k+1 and e_k+2 to 0
  function automatic bit lone_transition(bit bits[$], int k);
    return bits[k-3] == bits[k-2] && bits[k-2] == bits[k-1] && bits[k-1] != bits[k] &&
        bits[k] == bits[k+1] && bits[k+1] == bits[k+2];
  endfunction

  // floor(s) = 4 needs P_k/2 + r >= 4. With kp and ki at 65535 and no shift, a saturated error
  // e_k-8 = -131071 and the integrator at its limit give P_k = 6.01553, so r must be at least
  // 0.99224. A step at one preamble transition (charge) drives I to 2^26, after which every
  // period is 2 + 1/64 and r steps by 1/64 per symbol. We then look, over index_frac, for a
  // later transition kick = j - 8 with r_j in that window and put a second step there. The
  // transitions are chosen so that the data-aided gating zeroes every other error the steps
  // cause. A ramp after symbol j makes e_j+1 depend on the sample its midpoint is taken from,
  // and low-level samples after it carry that into the later instants.
  task automatic midpoint_four_case(string label);
    localparam longint R_MIN = longint'(0.99224 * (2.0 ** 32)) + 1;
    bit bits[$];
    int saved_i[$];
    int saved_q[$];
    logic [23:0] lfsr = cfg_value.pre_seed;
    int charge = -1;
    int search_len = 1200;
    int kick = 0;
    int j = 0;
    int base;
    bit charged;
    bit found = 1'b0;

    for (int k = 0; k < search_len + 40; k++) begin
      bits.push_back(lfsr[0]);
      lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
    end
    for (int k = 40; k < search_len && charge < 0; k++) if (lone_transition(bits, k)) charge = k;
    check(charge > 0, {label, ": no preamble transition between runs of three"});
    start_desc.prof.acq.preamble_len = 14'(search_len + 40);

    for (int frac = 0; frac < 256 && !found; frac++) begin
      index_frac = frac;

      // Charge, with the step end moved until e_charge fills the integrator
      charged = 1'b0;
      for (int high_end = 0; high_end <= 2 && !charged; high_end++) begin
        clear_input(2 * search_len + 40);
        run_model(1'b0);
        place_step(charge, high_end);
        run_model(1'b0);
        charged = model_integ[charge+8] == INT_LIMIT;
      end
      if (!charged) continue;

      for (int k = charge + 16; k + 8 < search_len && !found; k++) begin
        if (!lone_transition(bits, k) || model_r[k+8] < R_MIN || model_integ[k+7] != INT_LIMIT)
          continue;
        saved_i = in_i;
        saved_q = in_q;
        place_step(k, 2);
        run_model(1'b0);
        if (model_error[k] == -131071 && model_ahead[k+8] == 4) begin
          found = 1'b1;
          kick = k;
          j = k + 8;
        end else begin
          in_i = saved_i;
          in_q = saved_q;
          run_model(1'b0);
        end
      end
    end
    check(found, {label, ": no index_frac and transition give a midpoint 4 samples ahead"});
    if (!found) return;

    // Midpoint of symbol j+1 taken from sample I_j + 4, where the ramp changes sign beside it.
    // Symbol j+1 is the first after the preamble, so its error is not gated.
    base = model_sample[j] - 2;
    while (in_i.size() > base + 100) begin
      void'(in_i.pop_back());
      void'(in_q.pop_back());
    end
    in_i[base+3] = -800;
    in_i[base+4] = 900;
    in_i[base+5] = 700;
    in_i[base+6] = 500;
    in_i[base+7] = 300;
    for (int n = base + 12; n < in_i.size(); n++) begin
      in_i[n] = $urandom_range(0, 200) - 100;
      in_q[n] = $urandom_range(0, 200) - 100;
    end
    start_desc.prof.acq.preamble_len = 14'(j + 1);
    run_model(1'b0);
    $display(
        "%s: index_frac %0d, charge at symbol %0d, kick at %0d, r_%0d = %.6f, P_%0d = %.6f", label,
        index_frac, charge, kick, j, real'(model_r[j]) / (2.0 ** 32), j,
        real'(model_r[j+1] - model_r[j]) / (2.0 ** 32) + real'(model_sample[j+1] - model_sample[j]));
    check(model_error[kick] == -131071 && model_integ[j-1] == INT_LIMIT, $sformatf(
          "%s: e_%0d = %0d and I_%0d = %0d, wanted a saturated error and the integrator at its limit",
          label,
          kick,
          model_error[kick],
          j - 1,
          model_integ[j-1]
          ));
    check(model_ahead[j] == 4 && model_farthest == 4, $sformatf(
          "%s: midpoint of symbol %0d %0d samples ahead, farthest %0d, wanted 4",
          label,
          j,
          model_ahead[j],
          model_farthest
          ));
    check(model_error[j+1] != 0, {label, ": midpoint 4 ahead reaches the loop"});
    run_against_model(label);
  endtask

  // The errors of symbols k and k+1 pass the data-aided gate and those of k-1
  // and k+2 are forced to 0: preamble bits A A B A A
  function automatic bit pair_bits(bit bits[$], int k);
    return bits[k-2] == bits[k-1] && bits[k-1] != bits[k] && bits[k+1] == bits[k-1] &&
        bits[k+2] == bits[k-1];
  endfunction

  // Also ungated at symbols k + 9 and k + 10, whose midpoints the test follows
  function automatic bit case_bits(bit bits[$], int k);
    return pair_bits(bits, k) && bits[k+8] != bits[k+9] && bits[k+9] != bits[k+10];
  endfunction

  // Errors of k to k+2 pass, those of k-1 and k+3 are forced to 0: A A B A B B
  function automatic bit triple_bits(bit bits[$], int k);
    return bits[k-2] == bits[k-1] && bits[k-1] != bits[k] && bits[k] != bits[k+1] &&
        bits[k+1] != bits[k+2] && bits[k+3] == bits[k+2];
  endfunction

  function automatic bit found_in(int list[$], int k);
    foreach (list[j]) if (list[j] == k) return 1'b1;
    return 1'b0;
  endfunction

  // Late errors at k and k+1 give a case at k+9, or with two_on_time at k+8
  // and k+9
  function automatic bit case_found(int k, bit two_on_time);
    if (two_on_time)
      return found_in(model_unfloored_two, k + 8) && found_in(model_unfloored_two, k + 9);
    return found_in(model_unfloored_three, k + 9);
  endfunction

  // Full-scale samples from the on-time instant of symbol k-1 on. With r near
  // 1 one of the first three shapes drives e_k and e_k+1 past the detector's
  // positive clamp, and one of the last three drives e_k to e_k+2 past the
  // negative clamp, which makes them exact. The symbols around them have zero
  // taps or gated errors.
  function automatic bit place_kick(int k, int sign, bit want_case, bit two_on_time);
    int kick[6][8] = '{
        '{-1, 1, 1, -1, -1, -1, 0, 0},
        '{-1, -1, 1, 1, -1, -1, 0, 0},
        '{-1, -1, -1, 1, 1, -1, 0, 0},
        '{-1, -1, -1, 1, 1, -1, -1, 1},
        '{-1, -1, 1, 1, -1, -1, 1, 1},
        '{-1, -1, 1, 1, -1, -1, 1, -1}
    };
    int errors = (sign > 0) ? 2 : 3;
    int first_shape = (sign > 0) ? 0 : 3;
    int limit = 3 * k + 60;
    int base;
    bit found;
    run_model(1'b0, limit);
    base = model_sample[k-1] - 2;
    for (int shape = first_shape; shape < first_shape + 3; shape++) begin
      for (int i = 0; i < 8; i++) begin
        in_i[base+i] = 2047 * kick[shape][i];
        in_q[base+i] = 2047 * kick[shape][i];
      end
      run_model(1'b0, limit);
      found = 1'b1;
      for (int j = k; j < k + errors; j++) if (model_error[j] != sign * 131071) found = 1'b0;
      if (want_case) found = found && case_found(k, two_on_time);
      if (found && model_timing_exact && !model_wrapped) return 1'b1;
    end
    for (int i = 0; i < 8; i++) begin
      in_i[base+i] = 0;
      in_q[base+i] = 0;
    end
    return 1'b0;
  endfunction

  // Small samples on the I rail around the instants of symbols k + 8 to
  // k + 10 make e_k+9 and e_k+10 nonzero, of one sign, and still exact
  function automatic bit place_ramp(int k, bit two_on_time);
    int ramp[3][6] = '{'{2, 0, -3, 2, -1, -2}, '{3, 0, 3, -2, 1, 2}, '{3, 0, -3, 2, -1, -1}};
    int scales[6] = '{40, 36, 44, 32, 48, 28};
    int limit = 3 * k + 60;
    int base = model_sample[k+8] - 3;
    longint first, second;
    bit found;
    for (int shape = 0; shape < 3; shape++)
    for (int scale = 0; scale < 6; scale++) begin
      for (int i = 0; i < 6; i++) in_i[base+i] = scales[scale] * ramp[shape][i];
      run_model(1'b0, limit);
      first  = model_error[k+9];
      second = model_error[k+10];
      found  = (first >= 8 && second >= 8) || (first <= -8 && second <= -8);
      if (found && case_found(k, two_on_time) && model_timing_exact && !model_wrapped) return 1'b1;
    end
    for (int i = 0; i < 6; i++) in_i[base+i] = 0;
    return 1'b0;
  endfunction

  // A saturated error moves P by 4/3 of a sample. Two late errors at k and
  // k+1 give P_k+8 and P_k+9 of 2/3 before the floor, which at r from 2/3 to
  // 1 would put the midpoint between k+8 and k+9, on-time k+9 and the
  // midpoint between k+9 and k+10 on one sample. The floor makes both periods
  // 1 and leaves the fraction of r as it was. Three early errors lengthen
  // three periods by 4/3 and so also keep the fraction. Pairs and triples
  // alternate to hold the integrator near 0, so r stays close to its start of
  // 15/16, where the full-scale shapes saturate.
  //
  // With two_on_time the caller sets kp to 65535, so a saturated error moves P
  // by 2 - 4.6e-5 samples. The pair then takes P_k+8 and P_k+9 to within a
  // few 1e-4 of 0 before the floor, which at r near 15/16 would put on-time
  // k+9 and k+10 on the samples of k+8 and k+9. The fraction of r is kept as
  // before, but every triple adds 6 samples where a pair takes away 2.
  task automatic floor_case(string label, int cases_wanted, bit two_on_time);
    localparam int SEARCH_LEN = 4000;
    bit bits[$];
    logic [23:0] lfsr = cfg_value.pre_seed;
    int cursor = 20;
    int cases = 0;
    int balance = 0;
    int fed = 0;
    int tail;
    int k;

    index_frac = 240;
    for (int j = 0; j < SEARCH_LEN + 20; j++) begin
      bits.push_back(lfsr[0]);
      lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
    end
    start_desc.prof.acq.preamble_len = 14'(SEARCH_LEN);
    clear_input(2 * SEARCH_LEN + 100);

    while (cases < cases_wanted) begin
      k = cursor;
      if (balance >= 0) begin
        while (k < SEARCH_LEN - 40 && !case_bits(bits, k)) k++;
        if (k >= SEARCH_LEN - 40) break;
        if (!place_kick(k, 1, 1'b1, two_on_time)) begin
          cursor = k + 1;
          continue;
        end
        void'(place_ramp(k, two_on_time));
        cases++;
        balance -= 2;
      end else begin
        while (k < SEARCH_LEN - 40 && !triple_bits(bits, k)) k++;
        if (k >= SEARCH_LEN - 40) break;
        if (!place_kick(k, -1, 1'b0, two_on_time)) begin
          cursor = k + 1;
          continue;
        end
        balance += 3;
      end
      cursor = k + 18;
    end

    // Zero input to the end, with the preamble ending inside it
    tail = 2 * cursor + 40;
    run_model(1'b0, 3 * cursor + 60);
    if (model_sample.size() > cursor && model_sample[cursor] + 40 > tail)
      tail = model_sample[cursor] + 40;
    while (in_i.size() > tail) begin
      void'(in_i.pop_back());
      void'(in_q.pop_back());
    end
    start_desc.prof.acq.preamble_len = 14'(cursor);
    run_model();

    if (two_on_time) begin
      // The instant that would share the sample reaches the loop
      foreach (model_unfloored_two[j]) begin
        k = model_unfloored_two[j];
        if (model_error[k+1] != 0) fed++;
      end
      $display("%s: %0d cases, %0d with the next on-time instant in the loop", label,
               model_unfloored_two.size(), fed);
      check(model_unfloored_two.size() >= 20, $sformatf(
            "%s: %0d cases, wanted at least 20", label, model_unfloored_two.size()));
      check(fed >= 20, $sformatf(
            "%s: %0d cases whose next on-time instant reaches the loop, wanted at least 20",
            label,
            fed
            ));
    end else begin
      foreach (model_unfloored_three[j]) begin
        k = model_unfloored_three[j];
        if (model_error[k] != 0 && model_error[k+1] != 0) fed++;
      end
      $display(
          "%s: %0d cases, %0d with both midpoints in the loop, %0d samples with three instants",
          label, model_unfloored_three.size(), fed, model_three.size());
      check(model_unfloored_three.size() >= 20, $sformatf(
            "%s: %0d cases, wanted at least 20", label, model_unfloored_three.size()));
      check(fed >= 20, $sformatf(
            "%s: %0d cases whose two midpoints reach the loop, wanted at least 20", label, fed));
    end
    check(model_timing_exact && !model_wrapped && model_rate_tol == 0, $sformatf(
          "%s: the model's timing is not exact (tolerance %0d)", label, model_rate_tol));

    mid_seen_i.delete();
    mid_seen_q.delete();
    run_against_model(label);
    check_midpoints(label);
  endtask

  // Every midpoint due on an accepted sample, in order, within 1 LSB (exact at mu = 0)
  task automatic check_midpoints(string label);
    int expected = 0;
    int bad = 0;
    repeat (20) drive_tick();
    foreach (model_mid_sample[k]) if (model_mid_sample[k] < in_i.size()) expected++;
    check(mid_seen_i.size() == expected, $sformatf(
          "%s: %0d midpoints evaluated, expected %0d", label, mid_seen_i.size(), expected));
    for (int k = 0; k < expected && k < mid_seen_i.size(); k++) begin
      real limit = model_mid_exact[k] ? 0.0 : 1.0;
      real d_i = mid_seen_i[k] - model_mid_i[k];
      real d_q = mid_seen_q[k] - model_mid_q[k];
      checks++;
      if (d_i > limit || d_i < -limit || d_q > limit || d_q < -limit) begin
        if (bad < 5)
          fail($sformatf(
               "%s: midpoint after symbol %0d is (%0d, %0d), expected (%0.2f, %0.2f)",
               label,
               k,
               mid_seen_i[k],
               mid_seen_q[k],
               model_mid_i[k],
               model_mid_q[k]
               ));
        bad++;
      end
    end
    if (bad > 5) fail($sformatf("%s: %0d midpoints off the model in all", label, bad));
  endtask

  // Preamble bit of symbol k
  function automatic bit preamble_bit(int k);
    logic [23:0] lfsr = cfg_value.pre_seed;
    for (int j = 0; j < k; j++) lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
    return lfsr[0];
  endfunction

  initial begin
    real kd;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "track";
    cfg_value = '0;
    cfg_value.pre_poly = 24'h00B400;
    cfg_value.pre_seed = 24'h00ACE1;
    cfg.cfg = cfg_value;
    in_link.valid = 1'b0;
    in_link.desc_valid = 1'b0;
    in_link.data = '0;
    in_link.desc = '0;
    start_desc = '0;
    start_desc.res.slips = 8'd5;
    start_desc.prof.acq.preamble_len = 14'(preamble_len);
    // Gardner gain per sample of timing error for these pulses, measured
    // once from the generator, and a loop of about 0.01 of the symbol rate
    kd = 0.9 * (RAIL_SCALE * AMPLITUDE) * (RAIL_SCALE * AMPLITUDE) / 4096.0;
    start_desc.prof.tim.kp = gain_of(0.02 / kd * (2.0 ** 32));
    start_desc.prof.tim.ki = gain_of(0.0001 / kd * (2.0 ** 32));
    if ($test$plusargs("OPEN_LOOP")) begin
      start_desc.prof.tim.kp = '0;
      start_desc.prof.tim.ki = '0;
    end
    rst_n = 1'b0;
    repeat (5) drive_tick();
    rst_n = 1'b1;
    drive_tick();

    case (test_name)
      "rate": begin
        // Symbol-rate errors of both signs and a timing seed error
        valid_pct = 80;
        ready_pct = 70;
        rate_error_ppm = 100.0;
        seed_error = 0.3;
        index_frac = 77;
        run_and_check("rate +100 ppm", 160);
        rate_error_ppm = -100.0;
        seed_error = -0.3;
        index_frac = 200;
        run_and_check("rate -100 ppm", 160);
        rate_error_ppm = 300.0;
        seed_error = 0.1;
        index_frac = 5;
        run_and_check("rate +300 ppm", 160);
      end
      "reset": begin
        rate_error_ppm = 50.0;
        seed_error = 0.2;
        index_frac = 128;
        generate_burst();
        fork
          drive_burst(1'b0);
          repeat (700) drive_tick();
        join_any
        disable fork;
        rst_n = 1'b0;
        in_link.valid = 1'b0;
        in_link.desc_valid = 1'b0;
        repeat (3) drive_tick();
        burst_id++;
        out_i.delete();
        out_q.delete();
        rst_n = 1'b1;
        run_and_check("after reset", 160);
      end
      "skip": begin
        ends   = 0;
        starts = 0;
        drive_burst(1'b1);
        while (ends == 0) drive_tick();
        check(starts == 1 && out_i.size() == 0, "skip: START and END only");
        check(end_desc.res.tim_rate == 0, "skip: tim_rate cleared");
        burst_id++;
        rate_error_ppm = 0.0;
        seed_error = 0.0;
        index_frac = 0;
        run_and_check("after skip", 160);
      end
      "boundary": begin
        int np;
        int j0;
        int n;
        np = 256;
        index_frac = 0;

        // Preamble end where the preamble has no transition into symbol P
        while (preamble_bit(np) != preamble_bit(np - 1)) np++;
        start_desc.prof.acq.preamble_len = 14'(np);
        start_desc.prof.tim.kp = '{mant: 16'd1000, shift: 6'd0};
        start_desc.prof.tim.ki = '{mant: 16'd3000, shift: 6'd4};
        clear_input(2 * np + 80);
        do begin
          for (int t = 2 * np; t <= 2 * np + 12; t++) begin
            in_i[t] = $urandom_range(0, 2000) - 1000;
            in_q[t] = $urandom_range(0, 2000) - 1000;
          end
          run_model();
        end while (gain_term(
            model_error[np], start_desc.prof.tim.ki
        ) == 0);
        run_against_model("preamble end");

        // The last loop error of a burst is still in the detector pipeline
        // when END leaves, so a burst that follows at once starts one error
        // late. The gap keeps this check on the loop itself, and
        // +BACK_TO_BACK runs it without.
        if (!$test$plusargs("BACK_TO_BACK")) repeat (20) drive_tick();

        // A short period puts the next midpoint on the same sample as symbol
        // j0 + 8, whose detector must still take the midpoint before it
        j0 = np + 20;
        start_desc.prof.tim.kp = '{mant: 16'd65535, shift: 6'd0};
        start_desc.prof.tim.ki = '{mant: 16'd100, shift: 6'd0};
        clear_input(2 * j0 + 80);
        in_i[7+2*j0] = 1500;
        in_i[8+2*j0] = 1500;
        n = 8 + 2 * (j0 + 8);
        in_q[n-1] = 1500;
        in_q[n] = 1500;
        in_i[n+1] = -700;
        in_q[n+2] = 900;
        run_against_model("short period");
      end
      "long_period": begin
        int tries;
        start_desc.prof.tim.kp = '{mant: 16'd65535, shift: 6'd0};
        start_desc.prof.tim.ki = '{mant: 16'd4000, shift: 6'd0};
        long_period_case("midpoint 2 ahead", 0, 2);
        repeat (20) drive_tick();
        long_period_case("midpoint 3 ahead", 255, 3);
        repeat (20) drive_tick();

        // A slow symbol rate keeps the period above 2 samples, so s reaches 2
        // whenever r passes within half the excess of 1. New noise is drawn
        // until the burst holds such a midpoint.
        start_desc.prof.tim.kp = gain_of(0.02 / kd * (2.0 ** 32));
        start_desc.prof.tim.ki = gain_of(0.0001 / kd * (2.0 ** 32));
        valid_pct = 90;
        ready_pct = 60;
        rate_error_ppm = -4000.0;
        seed_error = 0.3;
        index_frac = 150;
        tries = 0;
        do begin
          generate_burst();
          run_model();
          tries++;
        end while (model_far_midpoints == 0 && tries < 8);
        check(model_far_midpoints > 0, "rate -4000 ppm: no midpoint 2 samples ahead in 8 bursts");
        run_against_model("rate -4000 ppm");
      end
      "midpoint_four": begin
        start_desc.prof.tim.kp = '{mant: 16'd65535, shift: 6'd0};
        start_desc.prof.tim.ki = '{mant: 16'd65535, shift: 6'd0};
        midpoint_four_case("midpoint 4 ahead");
      end
      "midpoint_three": begin
        start_desc.prof.tim.kp = '{mant: 16'd43691, shift: 6'd0};
        start_desc.prof.tim.ki = '{mant: 16'd1, shift: 6'd0};
        floor_case("three instants", 30, 1'b0);
        repeat (20) drive_tick();

        // Same burst with input gaps and output backpressure
        valid_pct = 70;
        ready_pct = 50;
        mid_seen_i.delete();
        mid_seen_q.delete();
        run_against_model("three instants, gaps");
        check_midpoints("three instants, gaps");
      end
      "period_floor": begin
        start_desc.prof.tim.kp = '{mant: 16'd65535, shift: 6'd0};
        start_desc.prof.tim.ki = '{mant: 16'd1, shift: 6'd0};
        floor_case("two on-time instants", 20, 1'b1);
        repeat (20) drive_tick();

        // Same burst with input gaps and output backpressure
        valid_pct = 70;
        ready_pct = 50;
        mid_seen_i.delete();
        mid_seen_q.delete();
        run_against_model("two on-time instants, gaps");
        check_midpoints("two on-time instants, gaps");
      end
      "queue": begin
        // Output backpressure holds several loop errors at once
        valid_pct = 100;
        ready_pct = 25;
        rate_error_ppm = 300.0;
        seed_error = 0.4;
        index_frac = 99;
        generate_burst();
        run_against_model("queue +300 ppm");
        repeat (20) drive_tick();
        rate_error_ppm = -200.0;
        seed_error = -0.35;
        index_frac = 3;
        ready_pct = 40;
        generate_burst();
        run_against_model("queue -200 ppm");
      end
      default: begin
        in_count = 0;
        rate_error_ppm = 100.0;
        seed_error = 0.25;
        if ($value$plusargs("PPM=%f", rate_error_ppm));
        if ($value$plusargs("SEED_ERROR=%f", seed_error));
        index_frac = 40;
        run_and_check("track", 160);
        // No gaps and no backpressure: one sample every clock
        check(in_last - in_first <= in_count + 4, $sformatf(
              "throughput: %0d samples over %0d clocks", in_count, in_last - in_first));
        $display("throughput: %0d samples over %0d clocks", in_count, in_last - in_first);
      end
    endcase

    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
