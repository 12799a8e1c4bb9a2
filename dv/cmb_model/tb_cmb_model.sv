// Combiner reference model and two-antenna generator against hand-computed cases
module tb_cmb_model;
  import bdg_pkg::*;
  import bdg_tb_pkg::*;

  logic clk;
  int checks;
  int errors;
  string scenario;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  bdg_tb_iq_if iq_a (.clk(clk));
  bdg_tb_iq_if iq_b (.clk(clk));

  // Time counter, 0 in the first clock
  initial begin
    iq_a.time_now = '0;
    forever @(posedge clk) iq_a.time_now <= iq_a.time_now + 64'd1;
  end
  assign iq_a.tready = 1'b1;
  assign iq_b.tready = 1'b1;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic bit near(real value, real expected, real tolerance);
    return bdg_dsp::abs_real(value - expected) <= tolerance;
  endfunction

  // -------------------------------------------------------------------------
  // Delay and fringe models
  // -------------------------------------------------------------------------

  task automatic models();
    bdg_cmb_model_t m;
    logic signed [31:0] tau;
    logic [31:0] theta;

    // 2^32 in tau_rate is 2^-16 samples per clock: one tau LSB per clock
    m = '0;
    m.tau0 = 32'sh0001_0000;
    m.tau_rate = 32'sh4000_0000;
    m.t0 = 64'd5000;
    tau = bdg_cmb_fixed::tau_model(m, 64'd5000);
    check(tau == 32'sh0001_0000, $sformatf("tau at t0: %08h, expected 00010000", tau));
    tau = bdg_cmb_fixed::tau_model(m, 64'd5008);
    check(tau == 32'sh0001_0002, $sformatf(
          "tau 8 clocks after t0 at 2^30: %08h, expected 00010002", tau));
    tau = bdg_cmb_fixed::tau_model(m, 64'd4999);
    check(tau == 32'sh0000_FFFF, $sformatf(
          "tau one clock before t0 floors: %08h, expected 0000FFFF", tau));

    // Negative rate and a large span: -2^31 x 2^20 >> 32 = -2^19
    m.tau0 = 0;
    m.tau_rate = 32'sh8000_0000;
    m.t0 = 64'd0;
    tau = bdg_cmb_fixed::tau_model(m, 64'd1048576);
    check(tau == -32'sd524288, $sformatf(
          "tau at rate -2^31 after 2^20 clocks: %0d, expected -524288", tau));

    // T - t0 is taken as a signed 40-bit value
    m.tau_rate = 32'sh0000_0001;
    m.t0 = 64'd0;
    tau = bdg_cmb_fixed::tau_model(m, 64'h80_0000_0000);
    check(tau == -32'sd128, $sformatf(
          "tau at T - t0 = 2^39 (read as -2^39): %0d, expected -128", tau));

    // theta: fringe 2^16 is one theta LSB per clock; theta wraps modulo 2^32
    m = '0;
    m.theta0 = 32'hFFFF_FFFE;
    m.fringe = 32'sh0001_0000;
    m.t0 = 64'd100;
    theta = bdg_cmb_fixed::theta_model(m, 64'd103);
    check(theta == 32'h0000_0001, $sformatf("theta wraps: %08h, expected 00000001", theta));
    m.fringe = -32'sd65536;
    theta = bdg_cmb_fixed::theta_model(m, 64'd103);
    check(theta == 32'hFFFF_FFFB, $sformatf(
          "theta at negative fringe: %08h, expected FFFFFFFB", theta));

    // A quarter cycle per 2^18 clocks: fringe 2^30 x 2^16 / 2^18 = 2^28
    m = '0;
    m.fringe = 32'sh1000_0000;
    theta = bdg_cmb_fixed::theta_model(m, 64'd262144);
    check(theta == 32'h4000_0000, $sformatf(
          "theta a quarter turn on: %08h, expected 40000000", theta));
  endtask

  // -------------------------------------------------------------------------
  // Interpolator, rotator and output sum
  // -------------------------------------------------------------------------

  task automatic arithmetic();
    int y;
    int c;
    int s;
    logic [31:0] word;
    bdg_sample_t a;
    bdg_sample_t b;
    bdg_sample_t out;

    // Farrow by the recipe, worked by hand: x(1) = 1000 at mu = 1/2 gives k = (-3000, 3000,
    // 6000), h = (1500, 6750, 3375) and y = floor((3375 x 10923 + 2^15) / 2^16) = 563
    y = bdg_cmb_fixed::farrow(0, 0, 1000, 0, 32768);
    check(y == 563, $sformatf("Farrow at 1/2 on x(1) = 1000: %0d, expected 563", y));

    // x(2) = 1000 at mu = 1/4: h = (250, -938, -235), y = -39
    y = bdg_cmb_fixed::farrow(0, 0, 0, 1000, 16384);
    check(y == -39, $sformatf("Farrow at 1/4 on x(2) = 1000: %0d, expected -39", y));
    y = bdg_cmb_fixed::farrow(-7, 1234, 99, -32768, 0);
    check(y == 1234, $sformatf("Farrow at mu = 0 gives x(0): %0d", y));

    // Within a unit of the real cubic over many fractions and taps
    for (int k = 0; k < 200; k++) begin
      int  taps  [4];
      int  mu;
      real exact;
      foreach (taps[i]) taps[i] = ((k * 7919 + i * 104729) % 20000) - 10000;
      mu = (k * 331) % 65536;
      y = bdg_cmb_fixed::farrow(taps[0], taps[1], taps[2], taps[3], mu);
      exact = bdg_cmb_fixed::lagrange(taps[0], taps[1], taps[2], taps[3], real'(mu) / 65536.0);
      check(bdg_dsp::abs_real(real'(y) - exact) <= 1.5 + 1e-4 * bdg_dsp::abs_real(exact), $sformatf(
            "Farrow %0d at mu %0d: %0d against the cubic's %.2f", k, mu, y, exact));
    end

    // Rotator: P = 0 gives (32767, 0), a quarter turn takes (1000, 0) to (0, -1000), an
    // eighth to (707, -707) with S(128) = 23170
    bdg_cmb_fixed::cos_sin(32'h0, c, s);
    check(c == 32767 && s == 0, $sformatf("rotator at P = 0: c %0d s %0d", c, s));
    word = bdg_cmb_fixed::rotate(1000, 0, 32'h4000_0000);
    check(word == {16'hFC18, 16'h0000}, $sformatf(
          "(1000, 0) turned by -1/4: %08h, expected FC180000", word));
    word = bdg_cmb_fixed::rotate(1000, 0, 32'h2000_0000);
    check(word == {-16'sd707, 16'sd707}, $sformatf("(1000, 0) turned by -1/8: %08h", word));

    // Rotation by -theta within 4 LSB of the ideal at any phase
    for (int k = 0; k < 200; k++) begin
      logic [31:0] phase;
      real turn;
      real er;
      real ei;
      phase = 32'(k) * 32'h0147_AE15;
      word  = bdg_cmb_fixed::rotate(20000, -9000, phase);
      turn  = -2.0 * bdg_dsp::pi() * real'(phase) / 4294967296.0;
      er    = 20000.0 * $cos(turn) + 9000.0 * $sin(turn);
      ei    = 20000.0 * $sin(turn) - 9000.0 * $cos(turn);
      check(near(real'(bdg_cmb_fixed::iq_re(word)), er, 4.0) && near(
            real'(bdg_cmb_fixed::iq_im(word)), ei, 4.0), $sformatf(
            "rotator at %08h: (%0d, %0d), ideal (%.1f, %.1f)",
            phase,
            bdg_cmb_fixed::iq_re(
                word
            ),
            bdg_cmb_fixed::iq_im(
                word
            ),
            er,
            ei
            ));
    end

    // Output sum with 1.0 = 32768
    a.i = 12'sd100;
    a.q = -12'sd100;
    b.i = 12'sd100;
    b.q = 12'sd3;
    out = bdg_cmb_fixed::combine(a, b, CMB_SOURCE_SUM, 16'd23170, 16'd23170);
    check(out.i == 12'sd141 && out.q == -12'sd69, $sformatf(
          "sum at 23170 each: (%0d, %0d), expected (141, -69)", out.i, out.q));
    a.i = 12'sd2047;
    b.i = 12'sd2047;
    a.q = -12'sd2048;
    b.q = -12'sd2048;
    out = bdg_cmb_fixed::combine(a, b, CMB_SOURCE_SUM, 16'd32768, 16'd32768);
    check(out.i == 12'sd2047 && out.q == -12'sd2048, $sformatf(
          "sum saturates: (%0d, %0d), expected (2047, -2048)", out.i, out.q));
    out = bdg_cmb_fixed::combine(a, b, CMB_SOURCE_SUM, 16'd16384, 16'd0);
    check(out.i == 12'sd1024 && out.q == -12'sd1024, $sformatf(
          "half of A: (%0d, %0d), expected (1024, -1024)", out.i, out.q));
    b.i = 12'sd5;
    out = bdg_cmb_fixed::combine(a, b, CMB_SOURCE_B, 16'd0, 16'd0);
    check(out.i == 12'sd5, $sformatf("B-only passes B at any weight: %0d", out.i));
    out = bdg_cmb_fixed::combine(a, b, CMB_SOURCE_A, 16'd0, 16'd0);
    check(out.i == 12'sd2047, $sformatf("A-only passes A at any weight: %0d", out.i));

    // freq_scale: 200 Msps at decim 2 is e = 2, m = 3855; 20 ksps of fe output e = 14, m = 3158
    word = 32'(bdg_cmb_fixed::freq_scale_word(200.0e6 / 425.0e6 / 2.0));
    check(word == 32'h2F0F, $sformatf("freq_scale of 200 Msps at decim 2: %04h, expected 2F0F", word
          ));
    word = 32'(bdg_cmb_fixed::freq_scale_word(20.0e3 / 425.0e6));
    check(word == 32'hEC56, $sformatf("freq_scale of 20 ksps: %04h, expected EC56", word));
  endtask

  // -------------------------------------------------------------------------
  // Source decision and record words
  // -------------------------------------------------------------------------

  task automatic decisions();
    bdg_cmb_window w;
    logic [31:0] words[4];
    bdg_cmb_source_e expect_used;
    bit expect_fallback;
    w = new();

    // The page's table, row by row
    for (int source = 0; source < 4; source++)
      for (int enable = 0; enable < 2; enable++)
        for (int aligned = 0; aligned < 2; aligned++)
          for (int locked = 0; locked < 2; locked++) begin
            w.open(8'd7, bdg_cmb_source_e'(source), enable, aligned, locked);
            expect_used = CMB_SOURCE_A;
            expect_fallback = 0;
            if (source == 1 || source == 2) expect_fallback = 1;
            if (enable && source == 1) begin
              expect_used = CMB_SOURCE_B;
              expect_fallback = 0;
            end
            if (enable && source == 2 && aligned && locked) begin
              expect_used = CMB_SOURCE_SUM;
              expect_fallback = 0;
            end
            check(w.used == expect_used && w.fallback == expect_fallback, $sformatf(
                  "profile source %0d enable %0d aligned %0d locked %0d: used %0d fallback %0d",
                  source,
                  enable,
                  aligned,
                  locked,
                  w.used,
                  w.fallback
                  ));
          end

    // The record page's example: combination, aligned, not locked reads 0x48
    w.open(8'd3, CMB_SOURCE_SUM, 1'b1, 1'b1, 1'b0);
    w.note(1'b0, 1'b1);
    w.close(32'sh0002_8000, 32'h4000_0000);
    w.words(words);
    check(
        words[0] == 32'h68 && words[1] == 32'h0002_8000 && words[2] == 32'h4000_0000 &&
              words[3] == 0,
        $sformatf("record words %08h %08h %08h %08h", words[0], words[1], words[2], words[3]));
  endtask

  // -------------------------------------------------------------------------
  // Back end on hand-made pairs
  // -------------------------------------------------------------------------

  function automatic bdg_sample_t sample (int re, int im);
    bdg_sample_t x;
    x.i = SAMPLE_W'(re);
    x.q = SAMPLE_W'(im);
    return x;
  endfunction

  task automatic back_end();
    bdg_cmb_be_model be;
    bdg_cmb_cfg_t cfg;
    bdg_cmb_prof_t prof;
    bdg_cmb_block blk;
    bdg_cmb_block blocks[$];
    bdg_rng rng;
    int locked_at;
    int unlocked_at;
    int good_blocks;
    int value;
    int last_value;

    cfg = '0;
    cfg.ks_log2 = 4;
    cfg.kb_log2 = 2;
    cfg.lock_mag = 16'd4096;
    cfg.lock_phase = 16'd2048;
    cfg.lock_count = 8'd3;
    cfg.unlock_count = 8'd2;
    cfg.phase_kp = '{mant: 16'd1, shift: 6'd0};
    cfg.phase_ki = '{mant: 16'd1, shift: 6'd20};
    prof = '0;
    prof.decim = 13'd4;
    prof.freq_scale = 16'h0800;
    be = new();
    be.set_cfg(cfg);
    be.set_profile(prof);

    // A = B = (100, 0): r0 = 10000, N = 4 x 10^8, nc = 10^8, power 10000, nref = 6.25 x 10^6,
    // so 256 nc = 4096 nref exactly and the block carries signal at lock_mag 4096
    for (int n = 0; n < 64; n++) begin
      blk = be.take(sample (100, 0), sample (100, 0), 1'b1, 1'b1, 1'b1);
      if (n < 63) check(blk == null, "no block before its 64th pair");
    end
    check(
        blk != null && blk.n_sum == 64'd400000000 && blk.nc == 64'd100000000 &&
              blk.power_a == 10000 && blk.nref == 64'd6250000 && blk.signal && blk.good,
        "block of A = B = 100: sums and lock test as worked by hand");
    check(blk.p_q16 == 0 && blk.theta_step == 0 && blk.freq_step == 0,
          "block of A = B: no phase error and no steps");

    // One more lock_mag step fails the magnitude test, and then nothing moves
    cfg.lock_mag = 16'd4097;
    be.set_cfg(cfg);
    for (int n = 0; n < 64; n++) blk = be.take(sample (100, 0), sample (100, 0), 1'b1, 1'b1, 1'b1);
    check(!blk.signal && !blk.good && blk.theta_step == 0, "lock_mag 4097: no signal, no step");
    cfg.lock_mag = 16'd4096;
    be.set_cfg(cfg);

    // B = j A: R0 = -j 10^4 per pair, p = -1/4 cycle. The block has signal but fails the
    // phase test; kp = 1 makes theta_step a quarter turn, 2^30. ki = 2^-20 per block of 64
    // samples at F = 1/2 sample per clock: 2^-20 x 2^-2 x 2^-6 x 2^-1 x 2^48 = 2^19.
    be.reset();
    for (int n = 0; n < 64; n++) blk = be.take(sample (100, 0), sample (0, 100), 1'b1, 1'b1, 1'b1);
    check(blk.p_q16 == -16384 && blk.signal && !blk.good, $sformatf(
          "B = j A: p %0d, expected -16384, signal and not good", blk.p_q16));
    check(blk.theta_step == 64'sd1073741824 && blk.freq_step == 64'sd524288, $sformatf(
          "B = j A: theta_step %0d, freq_step %0d, expected 2^30 and 2^19",
          blk.theta_step,
          blk.freq_step
          ));

    // Lock after the third good block, unlock after the second bad one
    be.reset();
    locked_at   = -1;
    unlocked_at = -1;
    good_blocks = 0;
    for (int n = 0; n < 8 * 64; n++) begin
      if (n < 5 * 64) blk = be.take(sample (100, 0), sample (100, 0), 1'b1, 1'b1, 1'b1);
      else blk = be.take(sample (100, 0), sample (0, 100), 1'b1, 1'b1, 1'b1);
      if (blk == null) continue;
      if (blk.good) good_blocks++;
      if (blk.lock_event) locked_at = blk.number;
      if (blk.unlock_event) unlocked_at = blk.number;
    end
    check(good_blocks == 5 && locked_at == 2 && unlocked_at == 6, $sformatf(
          "good %0d, locked at block %0d, unlocked at %0d; expected 5, 2, 6",
          good_blocks,
          locked_at,
          unlocked_at
          ));

    // Uncorrelated B (alternating sign in every sub-block): R0 = 0, no signal
    be.reset();
    for (int n = 0; n < 64; n++)
      blk = be.take(sample (100, 0), sample ((n % 2) ? 100 : -100, 0), 1'b1, 1'b1, 1'b1);
    check(blk.n_sum == 0 && !blk.signal, "B alternating against constant A: no signal");

    // B one sample late, B(n) = A(n - 1), on A = (300, 300, 300, 300, -300, ...), worked by
    // hand: sub-block 0 has rp = 15 x 90000 / 16 = 84375 and rm = 90000 / 16 = 5625 (the pair
    // before it is zero), the others rp = 90000 and rm = 0. Mp = 354375, Mm = 5625, so
    // d = floor(32768 x 348750 / 360000) = 31744 and tau_step = 31744 x decim 4 x 2 = 253952.
    cfg.delay_k  = '{mant: 16'd1, shift: 6'd0};
    cfg.lock_mag = 16'd256;
    be.set_cfg(cfg);
    be.reset();
    last_value = -300;
    for (int n = 0; n < 64; n++) begin
      value = (n % 8 < 4) ? 300 : -300;
      blk = be.take(sample (value, 0), sample (last_value, 0), 1'b1, 1'b1, 1'b1);
      last_value = value;
    end
    check(blk.signal && blk.d_q15 == 31744 && blk.tau_step == 253952, $sformatf(
          "B late by one sample: signal %0d, d %0d, tau_step %0d, expected 31744 and 253952",
          blk.signal,
          blk.d_q15,
          blk.tau_step
          ));
    cfg.lock_mag = 16'd4096;
    be.set_cfg(cfg);

    // An in-window pair that does not count discards the block
    be.reset();
    for (int n = 0; n < 63; n++) void'(be.take(sample (100, 0), sample (100, 0), 1'b1, 1'b1, 1'b1));
    blk = be.take(sample (100, 0), sample (100, 0), 1'b1, 1'b1, 1'b0);
    check(blk == null && be.sub == 0 && be.in_sub == 0,
          "a pair with B unaligned discards the block");
  endtask

  // -------------------------------------------------------------------------
  // Windows of the back end: source, link, fallback event and records
  // -------------------------------------------------------------------------

  task automatic windows();
    bdg_cmb_win_model w;
    bdg_cmb_cfg_t cfg;
    bdg_cmb_prof_t prof;
    bdg_cmb_link in;
    bdg_sample_t b;
    bit start;
    bit open;
    bit close;
    bit locked;
    bit align_pulse;
    logic [BURST_ID_W-1:0] id;
    int fallbacks;
    logic [31:0] words[4];

    w = new();
    cfg = '0;
    cfg.enable = 1;
    cfg.w_a = 16'd16384;
    cfg.w_b = 16'd16384;
    prof = '0;
    fallbacks = 0;

    // Clock 10: start and open of window 5 on a SUM profile, B aligned, not locked: A with
    // fallback. Clock 30: B profile, window 6, locked. Clock 40: window 7 (SUM, locked)
    // opens on the open window 6 and ends it. Clock 50: window 7 closes.
    for (int t = 0; t < 60; t++) begin
      start = (t == 10 || t == 30 || t == 40);
      open = start;
      close = (t == 21 || t == 50);
      id = (t < 30) ? 8'd5 : (t < 40) ? 8'd6 : 8'd7;
      prof.source = (t == 30) ? CMB_SOURCE_B : CMB_SOURCE_SUM;
      locked = (t >= 25);
      align_pulse = (t == 10 || t == 15);
      in = new();
      in.valid = 1;
      in.in_win = (t >= 11 && t <= 21) || (t >= 31);
      in.burst_id = id;
      in.sample.i = 12'sd100;
      in.sample.q = 12'sd0;
      b.i = 12'sd0;
      b.q = 12'sd60;
      w.step(64'(t), start, prof, open, id, close, 1'b0, cfg, 1'b1, locked, align_pulse, 1'b0,
             32'(t * 16), 32'(t * 256), in, b);
      if (w.fallback_out) begin
        fallbacks++;
        check(t == 11, $sformatf("fallback event in clock %0d, expected 11", t));
      end
    end
    check(fallbacks == 1, $sformatf("%0d fallback events, expected 1", fallbacks));
    check(w.records.size() == 3, $sformatf("%0d records, expected 3", w.records.size()));
    if (w.records.size() == 3) begin
      w.records[0].words(words);
      check(
          w.records[0].burst_id == 5 && words[0] == 32'h58 && words[1] == 21 * 16 &&
                words[2] == 21 * 256,
          $sformatf(
          "window 5: id %0d words %08h %08h %08h",
          w.records[0].burst_id,
          words[0],
          words[1],
          words[2]
          ));
      w.records[1].words(words);
      check(w.records[1].burst_id == 6 && words[0] == 32'h45 && words[1] == 40 * 16, $sformatf(
            "window 6 (ended by the open of 7): words %08h %08h", words[0], words[1]));
      w.records[2].words(words);
      check(w.records[2].burst_id == 7 && words[0] == 32'h46 && words[1] == 50 * 16, $sformatf(
            "window 7: words %08h %08h", words[0], words[1]));
    end

    // Link: 3 clocks late; A in window 5, B from clock 31, the half-and-half sum
    // (100 x 16384 + 2^14) / 2^15 = 50 and (60 x 16384 + 2^14) / 2^15 = 30 from clock 41
    foreach (w.links[k]) begin
      bdg_cmb_link l;
      int want_i;
      int want_q;
      l = w.links[k];
      check(l.clock == k + 3, $sformatf("link of clock %0d leaves in %0d", k, l.clock));
      want_i = 100;
      want_q = 0;
      if (l.in_win && k >= 31 && k <= 40) begin
        want_i = 0;
        want_q = 60;
      end
      if (l.in_win && k >= 41) begin
        want_i = 50;
        want_q = 30;
      end
      check(l.sample.i == want_i && l.sample.q == want_q, $sformatf(
            "link sample of clock %0d: (%0d, %0d), expected (%0d, %0d)",
            k,
            l.sample.i,
            l.sample.q,
            want_i,
            want_q
            ));
    end
  endtask

  // -------------------------------------------------------------------------
  // Input side, clock by clock, on hand-made beats
  // -------------------------------------------------------------------------

  // Drive the model for a clock with an A beat every a_every clocks and a B beat of sample
  // n - b_lag every clock where the A grid had sample n b_lag clocks... kept simple: both
  // ports carry index-coded samples so a read shows which sample it took.
  function automatic logic [31:0] coded(longint n);
    return bdg_cmb_fixed::pack_iq(n % 30000, -(n % 20000));
  endfunction

  task automatic input_side();
    bdg_cmb_in_model m;
    bdg_cmb_model_t set;
    bdg_cmb_pair pr;
    longint t;
    longint a_n;
    longint b_n;
    int pulses;
    int pulse_clock;
    int pulses_delay;
    longint b_lag;
    bit found;
    longint j_beat;

    // D = 100, tau = 20.25 samples, marks on sample 37 of both ports with B 10 clocks late:
    // beat 1000 reads taps 919 to 922 with mu = 16384 (the page's example)
    m = new(1024);
    m.enable = 1;
    m.d_ref_reg = 16'd100;
    set = '0;
    set.tau0 = 32'sd1327104;
    m.model_in = set;
    m.model_load = 1;
    m.step(64'd0, 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
    m.model_load = 0;
    b_lag = 10;
    found = 0;
    for (t = 1; t < 1200; t++) begin
      a_n = t - 1;
      b_n = t - 1 - b_lag;
      m.step(64'(t), 1'b1, coded(a_n), a_n == 37, b_n >= 0, coded(b_n), b_n == 37);
      if (t == 1) check(m.pairs[$].a_zero && m.pairs[$].a_data == 0, "A zero while j < D");
      if (a_n == 1000) begin
        pr = m.pairs[$];
        found = 1;
        check(pr.p == 920 && pr.mu == 16384 && !pr.b_zero, $sformatf(
              "beat 1000 at D 100, tau 20.25: %s", pr.sprint()));
        check(pr.a_data == coded(900), $sformatf("beat 1000 reads A sample 900: %08h", pr.a_data));
      end
    end
    check(found && m.alignments == 1 && m.align_errors == 0 && m.off == 0, $sformatf(
          "aligned once with offset %0d and %0d errors", m.off, m.align_errors));

    // B marked one sample off at 437: the pair is checked in the clock of the later mark
    // and the pulse comes in the next clock; B realigns at the marks of 837
    m = new(1024);
    m.enable = 1;
    pulses = 0;
    pulse_clock = -1;
    for (t = 0; t < 1000; t++) begin
      a_n = t;
      b_n = t - 20;
      m.step(64'(t), 1'b1, coded(a_n), a_n % 400 == 37, b_n >= 0, coded(b_n),
             b_n == 37 || b_n == 438 || b_n == 837);
      if (m.align_err_out) begin
        pulses++;
        pulse_clock = int'(t);
      end
    end
    check(pulses == 1 && pulse_clock == 459, $sformatf(
          "bad mark: %0d pulses, at clock %0d, expected 1 at 459 (B mark at 458 + 1)",
          pulses,
          pulse_clock
          ));
    check(m.aligned && m.alignments == 2, $sformatf("realigned: alignments %0d", m.alignments));

    // A mark with no B mark: error at m + 64, pulse in m + 65
    m = new(1024);
    m.enable = 1;
    pulses = 0;
    for (t = 0; t < 700; t++) begin
      m.step(64'(t), 1'b1, coded(t), t == 37 || t == 437, 1'b1, coded(t), t == 37);
      if (m.align_err_out) begin
        pulses++;
        pulse_clock = int'(t);
      end
    end
    check(pulses == 1 && pulse_clock == 437 + 65, $sformatf(
          "lone A mark: %0d pulses at %0d, expected one at %0d", pulses, pulse_clock, 437 + 65));

    // B carrying its samples 64 clocks after A, marks on samples 37 and 437: the B mark
    // comes in the last clock A's mark is pending, so B aligns with offset -64 and the second
    // pair checks. At 65 clocks every mark expires unpaired and B never aligns.
    for (int late = 64; late <= 65; late++) begin
      m = new(1024);
      m.enable = 1;
      for (t = 0; t < 700; t++)
      m.step(64'(t), 1'b1, coded(t), t == 37 || t == 437, 1'b1, coded(t - late),
             t - late == 37 || t - late == 437);
      if (late == 64)
        check(m.alignments == 1 && m.align_errors == 0 && m.off == -64 && m.aligned, $sformatf(
              "B 64 clocks late: alignments %0d, errors %0d, offset %0d",
              m.alignments,
              m.align_errors,
              m.off
              ));
      else
        check(m.alignments == 0 && m.align_errors == 0 && !m.aligned, $sformatf(
              "B 65 clocks late: alignments %0d, errors %0d", m.alignments, m.align_errors));
    end

    // B drops beats until its index is 65 behind A's: error
    m = new(1024);
    m.enable = 1;
    b_n = 0;
    for (t = 0; t < 300; t++) begin
      m.step(64'(t), 1'b1, coded(t), t == 10, t < 100 || t >= 166, coded(b_n), b_n == 10);
      if (t < 100 || t >= 166) b_n++;
    end
    check(m.align_errors == 1 && m.last_error.substr(0, 6) == "B index", $sformatf(
          "B 65 beats behind: %0d errors, last '%s'", m.align_errors, m.last_error));

    // Disable: unaligned from the next clock, no error
    m = new(1024);
    m.enable = 1;
    for (t = 0; t < 100; t++) m.step(64'(t), 1'b1, coded(t), t == 10, 1'b1, coded(t), t == 10);
    check(m.aligned, "aligned before the disable");
    m.enable = 0;
    m.step(64'd100, 1'b1, coded(100), 1'b0, 1'b1, coded(100), 1'b0);
    check(m.aligned_out && !m.aligned, "still aligned in the clock of enable 0, not after");
    m.step(64'd101, 1'b1, coded(101), 1'b0, 1'b1, coded(101), 1'b0);
    check(!m.aligned_out && m.align_errors == 0 && m.pairs[$].b_zero, "disable: no error, B zero");

    // Clamp: tau of 120 samples at D = 100 is held at (D - 2) x 2^16 + 65535
    m = new(1024);
    m.enable = 1;
    m.d_ref_reg = 16'd100;
    set = '0;
    set.tau0 = 32'sd7864320;
    m.model_in = set;
    m.model_load = 1;
    m.step(64'd0, 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
    m.model_load = 0;
    pulses_delay = 0;
    for (t = 1; t < 40; t++) begin
      m.step(64'(t), 1'b1, coded(t), 1'b0, 1'b1, coded(t), 1'b0);
      if (m.delay_err_out) pulses_delay++;
    end
    check(m.pairs[$].tau == 32'sd6488063 && pulses_delay == 32, $sformatf(
          "clamped tau %0d (expected 6488063), %0d delay pulses (expected 32: beats of clocks 7 to 38, pulses in 8 to 39)",
          m.pairs[$].tau,
          pulses_delay
          ));

    // Model load in clock 50: beats of clock 56 still use the old set, those of 57 the new
    m.model_in.tau0 = 32'sd65536;
    for (t = 40; t < 60; t++) begin
      m.model_load = (t == 50);
      m.step(64'(t), 1'b1, coded(t), 1'b0, 1'b1, coded(t), 1'b0);
      if (t == 56) check(m.pairs[$].tau == 32'sd6488063, "beat of c_L + 6 uses the old model");
      if (t == 57) check(m.pairs[$].tau == 32'sd65536, "beat of c_L + 7 uses the new model");
    end

    // Corrections: freq_step of 2^32 adds 2^-16 cycles per clock to theta, after the update
    m = new(1024);
    m.update = 1;
    m.freq_step = 32'sh0100_0000;
    m.theta_step = 32'sh0000_1000;
    m.step(64'd0, 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
    m.update = 0;
    for (t = 1; t < 20; t++) m.step(64'(t), 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
    // theta(c) = 2^12 + (c - 1) x 2^24 / 2^16 for c >= 1; theta_out in clock 19 is theta(12)
    check(m.theta_out == 32'h1000 + 11 * 256 && m.freq_corr_out == 32'sh0100_0000, $sformatf(
          "theta_out %08h (expected %08h), freq_corr %08h",
          m.theta_out,
          32'h1000 + 11 * 256,
          m.freq_corr_out
          ));

    // D change by two samples between windows: A gives zero for 8 beats
    m = new(1024);
    m.d_ref_reg = 16'd10;
    for (t = 0; t < 50; t++) m.step(64'(t), 1'b1, coded(t), 1'b0, 1'b0, '0, 1'b0);
    m.d_ref_reg = 16'd12;
    found = 1;
    for (t = 50; t < 70; t++) begin
      m.step(64'(t), 1'b1, coded(t), 1'b0, 1'b0, '0, 1'b0);
      if (t >= 51 && t < 59) found &= m.pairs[$].a_zero;
      if (t >= 59) found &= !m.pairs[$].a_zero && m.pairs[$].a_data == coded(t - 12);
    end
    check(found, "A jump of two samples: 8 zero beats, then A sample j - 12");

    // D = 0 and tau = -10: B is read 10 samples back. Marks on beat 5 of both ports align B
    // from clock 6, a B jump, so beats 6 to 13 give zero B; from 14 B is sample j - 10 (the
    // rotator at P = 0 keeps values under 2^14 exactly)
    m = new(1024);
    m.enable = 1;
    set = '0;
    set.tau0 = -32'sd655360;
    m.model_in = set;
    m.model_load = 1;
    m.step(64'd0, 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
    m.model_load = 0;
    found = 1;
    for (t = 1; t < 40; t++) begin
      m.step(64'(t), 1'b1, coded(t - 1), t == 6, 1'b1, coded(t - 1), t == 6);
      j_beat = t - 1;
      if (j_beat >= 6 && j_beat <= 13) found &= m.pairs[$].b_zero;
      if (j_beat >= 14) found &= !m.pairs[$].b_zero && m.pairs[$].b_data == coded(j_beat - 10);
    end
    check(found && m.off == 0, "B jump at alignment: 8 zero beats, then B sample j - 10");

    // A receive reset drops the pairs still in the pipeline and restarts the beat count
    for (t = 40; t < 43; t++) begin
      m.rx_rst_n = (t != 41);
      m.step(64'(t), t != 41, coded(t), 1'b0, t != 41, coded(t), 1'b0);
    end
    check(
        m.pairs.size() > 0 && m.pairs[$].index == 0 && m.pairs[$ - 1].out_clock < 41 &&
              !m.aligned && m.wa == 1,
        $sformatf("receive reset: last pairs %s / %s", m.pairs[$-1].sprint(), m.pairs[$].sprint()));

    // A D_ref write while a window is open waits for its close: open in clock 10, write in
    // 20, close in 30, beats from clock 31 read j - 5 after the 8 beats of the jump (the
    // first D of 2, taken at the end of clock 0, is a jump from 0 too)
    m = new(1024);
    m.d_ref_reg = 16'd2;
    found = 1;
    for (t = 0; t < 40; t++) begin
      m.fe_open  = (t == 10);
      m.fe_close = (t == 30);
      if (t == 20) m.d_ref_reg = 16'd5;
      m.step(64'(t), 1'b1, coded(t), 1'b0, 1'b0, '0, 1'b0);
      if (t >= 10 && t <= 30) found &= m.pairs[$].a_data == coded(t - 2);
      if (t >= 31 + 8) found &= m.pairs[$].a_data == coded(t - 5);
    end
    check(found, "D_ref written in an open window takes effect after its close");
  endtask

  // -------------------------------------------------------------------------
  // Generator and input side together: B late by tau with fringe phase theta, lined up
  // -------------------------------------------------------------------------

  bdg_air_cfg air;
  bdg_burst_gen gen;
  bdg_pm_burst_gen pm_gen;
  bdg_iq_driver iq;
  bdg_cmb_driver drv;
  bdg_cmb_in_model line;
  int a_marks;
  int b_marks;

  function automatic bdg_tb_code tiny_code();
    bdg_tb_code code;
    code = new("tiny");
    code.codewords = 0;
    return code;
  endfunction

  real t_start;

  // Fresh sources on both ports, marks every 400 samples from sample 37, no noise on either.
  // The grids start just after the present clock, so scenarios can follow one another.
  function automatic void setup(bit pm);
    t_start = real'(iq_a.time_now) + 10.0;
    air = new();
    air.noise_on = 0;
    pm_gen = new(air, 11);
    if (pm) gen = pm_gen;
    else gen = new(air, 11);
    gen.add_code(tiny_code(), 0);
    iq = new(iq_a, air, gen, 5);
    drv = new(iq_a, iq_b, air, gen, iq, 9);
    drv.b_noise_on = 0;
    drv.jitter_max = 2;
    iq.jitter_max = 2;
    drv.mark_period = 400;
    drv.mark_first = 37;
    line = new(4096);
    line.debug = $test$plusargs("debug");
    line.enable = 1;
    line.d_ref_reg = 16'd100;
    drv.chan_a.epoch = t_start;
    drv.chan_b.epoch = t_start;
  endfunction

  function automatic bdg_burst psk_burst(real at);
    bdg_burst b;
    b = new();
    b.code_pick = 0;
    b.esn0_centi_db = 2000;
    gen.build(b);
    gen.place(b, longint'(t_start + at), 20000, 0.0);
    return b;
  endfunction

  // Load the channels' model set for the line's D_ref at the start, then run both ports into
  // the line model
  task automatic run_line(int clocks);
    line.model_in   = drv.model_set(longint'(t_start), int'(line.d_ref_reg));
    line.model_load = 1;
    line.step(iq_a.time_now, 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
    line.model_load = 0;
    a_marks = 0;
    b_marks = 0;
    fork
      iq.run();
      drv.run();
    join_none
    repeat (clocks) begin
      @(posedge clk);
      #0.5;
      line.step(iq_a.time_now + 1, iq_a.tvalid, iq_a.tdata, iq_a.tuser, iq_b.tvalid, iq_b.tdata,
                iq_b.tuser);
      if (iq_a.tvalid && iq_a.tuser) a_marks++;
      if (iq_b.tvalid && iq_b.tuser) b_marks++;
    end
    disable fork;
  endtask

  // Largest error of B against A over the pairs with both, its rms level, and the real part
  // of their correlation coefficient, which a wrong theta would lower
  function automatic void compare(output int compared, output real worst, output real level,
                                  output real rho);
    real pa;
    real pb;
    real cr;
    real ci;
    real err;
    int  ar;
    int  ai;
    int  br;
    int  bi;
    compared = 0;
    worst = 0.0;
    pa = 0.0;
    pb = 0.0;
    cr = 0.0;
    ci = 0.0;
    foreach (line.pairs[k]) begin
      if (line.pairs[k].b_zero || line.pairs[k].a_zero) continue;
      ar = bdg_cmb_fixed::iq_re(line.pairs[k].a_data);
      ai = bdg_cmb_fixed::iq_im(line.pairs[k].a_data);
      br = bdg_cmb_fixed::iq_re(line.pairs[k].b_data);
      bi = bdg_cmb_fixed::iq_im(line.pairs[k].b_data);
      pa += real'(ar) ** 2 + real'(ai) ** 2;
      pb += real'(br) ** 2 + real'(bi) ** 2;
      cr += real'(ar) * real'(br) + real'(ai) * real'(bi);
      ci += real'(ai) * real'(br) - real'(ar) * real'(bi);
      err = $sqrt(real'(br - ar) ** 2 + real'(bi - ai) ** 2);
      if (err > worst) worst = err;
      if (line.debug && err > 1000.0) $display("large error %.1f: %s", err, line.pairs[k].sprint());
      compared++;
    end
    level = $sqrt(pa / real'((compared > 0) ? compared : 1));
    rho   = (pa > 0.0 && pb > 0.0) ? cr / $sqrt(pa * pb) : 0.0;
  endfunction

  task automatic channel();
    bdg_cmb_model_t m;
    int skew;
    int compared;
    real worst;
    real level;
    real rho;

    void'($value$plusargs("skew=%d", skew));
    setup(0);
    drv.skew = skew;
    drv.chan_b.delay = 37.3125;
    drv.chan_b.phase = 0.15;
    drv.start(t_start);
    drv.add_burst(psk_burst(600));

    // 37.3125 x 2^16 = 2445312 and 0.15 x 2^32 = 644245094.4
    m = drv.model_set(longint'(t_start), 100);
    check(m.tau0 == 32'sd2445312 && m.theta0 == 32'd644245094 && m.tau_rate == 0 && m.fringe == 0,
          $sformatf("model set from the channel: tau0 %0d theta0 %0d", m.tau0, m.theta0));
    run_line(6000);

    check(a_marks >= 3 && a_marks == b_marks, $sformatf("marks seen: A %0d, B %0d", a_marks, b_marks
          ));
    check(
        line.alignments == 1 && line.align_errors == 0, $sformatf(
        "alignments %0d, alignment errors %0d, expected 1 and 0", line.alignments, line.align_errors
        ));

    // Once aligned, B read tau late and turned back by theta matches A within the cubic's
    // error on a signal of 4 samples per symbol
    compare(compared, worst, level, rho);
    check(compared > 1000, $sformatf("%0d pairs with B", compared));
    check(worst < 0.05 * level, $sformatf(
          "largest B - A error %.2f against an rms of %.1f", worst, level));
    check(rho > 0.999, $sformatf("correlation of B with A %.5f", rho));
    $display("channel: skew %0d, %0d pairs, largest error %.2f, rms level %.1f, correlation %.5f",
             skew, compared, worst, level, rho);
  endtask

  // A PM burst, B late by 5.5 samples and drifting later at 7 x 10^-6 samples per clock, with
  // a fringe of 5 x 10^-6 cycles per clock, near the top of the registers' range
  task automatic channel_pm();
    bdg_pm_burst b;
    int compared;
    real worst;
    real level;
    real rho;
    setup(1);
    drv.skew = -30;
    drv.chan_b.delay = 5.5;
    drv.chan_b.delay_rate = 7e-6;
    drv.chan_b.fringe = 5e-6;
    drv.chan_b.phase = 0.7;
    void'($value$plusargs("pm_delay=%f", drv.chan_b.delay));
    void'($value$plusargs("pm_rate=%f", drv.chan_b.delay_rate));
    void'($value$plusargs("pm_fringe=%f", drv.chan_b.fringe));
    b = new();
    b.code_pick = 0;
    b.esn0_centi_db = 2000;
    b.sc_cycles = 4;
    b.mod_milli_rad = 1000;
    pm_gen.build_pm(b);
    pm_gen.place(b, longint'(t_start) + 600, 20000, 0.0);
    drv.start(t_start);
    drv.add_burst(b);
    run_line(6000);
    compare(compared, worst, level, rho);
    check(line.alignments == 1 && line.align_errors == 0 && compared > 1000, $sformatf(
          "PM: alignments %0d, errors %0d, %0d pairs", line.alignments, line.align_errors, compared
          ));
    // The line's tau follows the channel's for the A sample read, taken D_ref samples before
    // the beat (beats use tau six clocks old)
    check(bdg_dsp::abs_real(
          real'(line.pairs[$].tau) / 65536.0 - drv.tau_truth(
              real'(line.pairs[$].clock) - 6.0 - 100.0 * air.clocks_per_sample)
          ) < 1e-4, $sformatf(
          "PM: tau at the end %.5f, channel %.5f",
          real'(line.pairs[$].tau) / 65536.0,
          drv.tau_truth(
              real'(line.pairs[$].clock) - 6.0
          )
          ));

    // The chip edges reach 0.45 of the sample rate, where the cubic is poor, so the check is
    // on the correlation: the subcarrier's third harmonic carries a tenth of the power
    check(rho > 0.97, $sformatf(
          "PM: correlation of B with A %.4f, largest error %.1f of %.1f rms", rho, worst, level));
    $display(
        "channel_pm: %0d pairs, correlation %.4f, largest error %.2f, rms level %.1f, tau at the end %.4f",
        compared, rho, worst, level, real'(line.pairs[$].tau) / 65536.0);
  endtask

  // B 3000.4 samples late at D_ref 3500, drifting at 5 x 10^-6 samples per clock, with a fringe
  // of 7 x 10^-6 cycles per clock: B's phase at its own sampling instant is 0.05 cycles on from
  // A's, and the models serve beats that read samples taken 8750 clocks earlier (0.06 cycles of
  // fringe), both of which the channel's model set must carry for the pair to line up in phase
  task automatic channel_far();
    int  compared;
    real worst;
    real level;
    real rho;
    setup(0);
    air.clocks_per_sample = 2.5;
    line = new(4096);
    line.debug = $test$plusargs("debug");
    line.enable = 1;
    line.d_ref_reg = 16'd3500;
    drv.chan_b.delay = 3000.4;
    drv.chan_b.delay_rate = 5e-6;
    drv.chan_b.fringe = 7e-6;
    drv.chan_b.phase = 0.3;
    void'($value$plusargs("far_delay=%f", drv.chan_b.delay));
    void'($value$plusargs("far_rate=%f", drv.chan_b.delay_rate));
    void'($value$plusargs("far_fringe=%f", drv.chan_b.fringe));
    drv.start(t_start);
    drv.add_burst(psk_burst(500));
    run_line(14000);
    compare(compared, worst, level, rho);
    check(
        line.alignments == 1 && line.align_errors == 0 && line.delay_errors == 0 && compared > 1000,
        $sformatf(
        "far: alignments %0d, errors %0d, %0d pairs", line.alignments, line.align_errors, compared
        ));
    check(rho > 0.999 && worst < 0.05 * level, $sformatf(
          "far: correlation %.5f, largest error %.1f of %.1f rms", rho, worst, level));
    $display("channel_far: %0d pairs, correlation %.5f, largest error %.2f, rms level %.1f",
             compared, rho, worst, level);
  endtask

  // The generator's faults, each seen by the line model as the page says
  task automatic faults();
    int  compared;
    real worst;
    real level;
    real rho;

    // Port B idle: never aligned, B zero, no error
    setup(0);
    drv.b_on = 0;
    drv.start(t_start);
    drv.add_burst(psk_burst(600));
    run_line(3000);
    check(line.alignments == 0 && line.align_errors == 0 && line.beats_zero_b == line.wa, $sformatf(
          "B idle: alignments %0d, errors %0d, zero B beats %0d of %0d",
          line.alignments,
          line.align_errors,
          line.beats_zero_b,
          line.wa
          ));

    // Noise alone on B: aligned, uncorrelated with A
    setup(0);
    drv.chan_b.signal_on = 0;
    drv.b_noise_on = 1;
    drv.chan_b.delay = 3.0;
    drv.start(t_start);
    drv.add_burst(psk_burst(600));
    run_line(6000);
    compare(compared, worst, level, rho);
    check(
        line.alignments == 1 && compared > 1000 && rho < 0.1, $sformatf(
        "B noise only: alignments %0d, %0d pairs, correlation %.3f", line.alignments, compared, rho
        ));

    // B's mark on sample 437 moved to 438: one error, then B realigns at 837
    setup(0);
    drv.skew = 20;
    drv.b_mark_move_at.push_back(437);
    drv.b_mark_move_by.push_back(1);
    drv.start(t_start);
    drv.add_burst(psk_burst(600));
    run_line(4000);
    check(line.align_errors == 1 && line.alignments == 2 && line.aligned, $sformatf(
          "bad B mark: errors %0d (%s), alignments %0d",
          line.align_errors,
          line.last_error,
          line.alignments
          ));

    // B sends sample 600 twice: the marks of 837 disagree, B realigns at 1237
    setup(0);
    drv.add_slip(600, 1);
    drv.start(t_start);
    drv.add_burst(psk_burst(600));
    run_line(5600);
    check(line.align_errors == 1 && line.alignments == 2 && line.aligned, $sformatf(
          "B repeats a sample: errors %0d (%s), alignments %0d",
          line.align_errors,
          line.last_error,
          line.alignments
          ));

    // A's mark on 437 dropped: B's is left unpaired
    setup(0);
    drv.skew = -40;
    drv.a_mark_drop.push_back(437);
    drv.start(t_start);
    drv.add_burst(psk_burst(600));
    run_line(4000);
    check(line.align_errors == 1 && line.last_error == "B mark unpaired" && line.alignments == 2,
          $sformatf(
          "A mark dropped: errors %0d (%s), alignments %0d",
          line.align_errors,
          line.last_error,
          line.alignments
          ));

    // B 70 clocks behind A: the marks never pair
    setup(0);
    drv.skew = 70;
    drv.jitter_max = 0;
    iq.jitter_max = 0;
    drv.start(t_start);
    drv.add_burst(psk_burst(600));
    run_line(4000);
    check(line.alignments == 0 && line.align_errors == 0, $sformatf(
          "B 70 clocks late: alignments %0d, errors %0d", line.alignments, line.align_errors));
  endtask

  // -------------------------------------------------------------------------
  // Closed loop through the line and back end models: the page's signs pull tau and theta in
  // -------------------------------------------------------------------------

  // Sum of 64 tones of scattered frequencies within a fifth of the sample rate, at time x in
  // samples. Many tones keep their beats from biasing a sub-block's phase trend.
  function automatic void tones(real x, output real re, output real im);
    real turn;
    real freq;
    re = 0.0;
    im = 0.0;
    for (int k = 0; k < 64; k++) begin
      freq = 0.2 * (2.0 * bdg_dsp::wrap_cycles(0.618034 * real'(k * k + 3 * k + 1)));
      turn = 2.0 * bdg_dsp::pi() * (freq * x + 0.37 * real'(k * k));
      re += 400.0 * $cos(turn);
      im += 400.0 * $sin(turn);
    end
  endfunction

  // With a fringe, B's phase runs at that many cycles per clock and the model has none, so the
  // frequency terms (ki and the trend detector) must find it
  task automatic closed_loop(real fringe);
    bdg_cmb_in_model m;
    bdg_cmb_be_model be;
    bdg_cmb_cfg_t cfg;
    bdg_cmb_prof_t prof;
    bdg_cmb_model_t set;
    bdg_cmb_pair pr;
    bdg_cmb_block blk;
    bdg_sample_t fa;
    bdg_sample_t fb;
    bdg_rng rng;
    real tau_true;
    real theta_true;
    real re;
    real im;
    real br;
    real bi;
    real c;
    real s;
    real acc_a_re;
    real acc_a_im;
    real acc_b_re;
    real acc_b_im;
    int half;
    int blocks;
    int update_at;
    real tau_err;
    real theta_err;
    real first_tau_err;
    real first_theta_err;
    real mean_tau;
    real mean_theta;
    int tail;

    rng = new(17);
    tau_true = 12.3;
    theta_true = 0.62;
    m = new(1024);
    m.enable = 1;
    m.d_ref_reg = 16'd40;
    set = '0;
    set.tau0 = 32'(longint'((tau_true - 0.35) * 65536.0));
    set.theta0 = 32'(longint'((theta_true + 0.08) * 4294967296.0));
    m.model_in = set;
    m.model_load = 1;
    m.step(64'd0, 1'b0, '0, 1'b0, 1'b0, '0, 1'b0);
    m.model_load = 0;

    cfg = '0;
    cfg.enable = 1;
    cfg.ks_log2 = 4'd7;
    cfg.kb_log2 = 4'd2;
    cfg.lock_mag = 16'd512;
    cfg.lock_phase = 16'd2048;
    cfg.lock_count = 8'd2;
    cfg.unlock_count = 8'd2;
    cfg.phase_kp = '{mant: 16'd16384, shift: 6'd16};
    cfg.delay_k = '{mant: 16'd16384, shift: 6'd16};
    if (fringe != 0.0) begin
      cfg.phase_ki = '{mant: 16'd20972, shift: 6'd20};
      cfg.freq_k   = '{mant: 16'd26214, shift: 6'd18};
    end
    prof = '0;
    prof.decim = 13'd2;
    prof.freq_scale = bdg_cmb_fixed::freq_scale_word(0.5);
    be = new();
    be.set_cfg(cfg);
    be.set_profile(prof);

    // Both ports carry one sample per clock, B = s(n - tau) exp(j 2 pi theta) plus noise; the
    // front ends are stood in for by a mean over two samples scaled to 12 bits
    half = 0;
    blocks = 0;
    update_at = -1;
    first_tau_err = 0.0;
    first_theta_err = 0.0;
    mean_tau = 0.0;
    mean_theta = 0.0;
    tail = 0;
    for (int t = 1; t < 180000; t++) begin
      logic [31:0] a_word;
      logic [31:0] b_word;
      tones(real'(t - 1), re, im);
      a_word = bdg_cmb_fixed::pack_iq(longint'(re + 300.0 * rng.gauss()),
                                      longint'(im + 300.0 * rng.gauss()));
      tones(real'(t - 1) - tau_true, br, bi);
      c = $cos(2.0 * bdg_dsp::pi() * (theta_true + fringe * real'(t - 1)));
      s = $sin(2.0 * bdg_dsp::pi() * (theta_true + fringe * real'(t - 1)));
      b_word = bdg_cmb_fixed::pack_iq(
          longint'(br * c - bi * s + 300.0 * rng.gauss()),
          longint'(br * s + bi * c + 300.0 * rng.gauss())
      );
      m.update = (t == update_at);
      m.step(64'(t), 1'b1, a_word, t == 20, 1'b1, b_word, t == 20);
      pr = m.pairs.pop_back();
      if (pr.a_zero || pr.b_zero) begin
        half = 0;
        continue;
      end
      acc_a_re = (half == 0) ? 0.0 : acc_a_re;
      acc_a_im = (half == 0) ? 0.0 : acc_a_im;
      acc_b_re = (half == 0) ? 0.0 : acc_b_re;
      acc_b_im = (half == 0) ? 0.0 : acc_b_im;
      acc_a_re += real'(bdg_cmb_fixed::iq_re(pr.a_data));
      acc_a_im += real'(bdg_cmb_fixed::iq_im(pr.a_data));
      acc_b_re += real'(bdg_cmb_fixed::iq_re(pr.b_data));
      acc_b_im += real'(bdg_cmb_fixed::iq_im(pr.b_data));
      half++;
      if (half < 2) continue;
      half = 0;
      fa.i = 12'(bdg_cmb_fixed::sat(longint'(acc_a_re / 16.0), 12));
      fa.q = 12'(bdg_cmb_fixed::sat(longint'(acc_a_im / 16.0), 12));
      fb.i = 12'(bdg_cmb_fixed::sat(longint'(acc_b_re / 16.0), 12));
      fb.q = 12'(bdg_cmb_fixed::sat(longint'(acc_b_im / 16.0), 12));
      blk  = be.take(fa, fb, 1'b1, 1'b1, 1'b1);
      if (blk == null) continue;
      blocks++;
      if (blk.signal) begin
        update_at = t + 50;
        m.tau_step = 32'(blk.tau_step);
        m.theta_step = 32'(blk.theta_step);
        m.freq_step = 32'(blk.freq_step);
      end
      tau_err = real'(m.tau_out) / 65536.0 - tau_true;
      // theta_out of clock t belongs to the beats of clock t - 1, which read samples D earlier
      theta_err = bdg_dsp::wrap_cycles(
          real'(m.theta_out) / 4294967296.0 - theta_true - fringe * real'(t - 2 - 40));
      if ($test$plusargs("debug") && blocks % 10 == 0)
        $display(
            "block %0d: signal %0d p %.5f f %.6f d %.4f steps %0d %0d %0d freq_corr %g theta error %.5f",
            blocks,
            blk.signal,
            blk.p,
            blk.f,
            blk.d,
            blk.theta_step,
            blk.freq_step,
            blk.tau_step,
            real'(m.freq_corr_out) / 281474976710656.0,
            theta_err
        );
      if (blocks > 135) begin
        mean_tau += tau_err;
        mean_theta += theta_err;
        tail++;
      end
      if (blocks == 1) begin
        first_tau_err   = tau_err;
        first_theta_err = theta_err;
      end
    end
    mean_tau /= real'((tail > 0) ? tail : 1);
    mean_theta /= real'((tail > 0) ? tail : 1);
    $display(
        "closed loop, fringe %g: %0d blocks, tau error %.4f samples (from %.4f), mean after block 135 %.4f, theta error %.5f cycles (from %.5f), mean %.5f, frequency correction %g",
        fringe, blocks, tau_err, first_tau_err, mean_tau, theta_err, first_theta_err, mean_theta,
        real'(m.freq_corr_out) / 281474976710656.0);
    check(blocks > 136 && be.locked, $sformatf(
          "closed loop: %0d blocks, locked %0d", blocks, be.locked));
    check(bdg_dsp::abs_real(mean_tau) < 0.02 && bdg_dsp::abs_real(mean_theta) < 0.003, $sformatf(
          "closed loop: mean errors after block 135: tau %.4f samples (from %.4f), theta %.5f cycles (from %.5f)",
          mean_tau,
          first_tau_err,
          mean_theta,
          first_theta_err
          ));
    if (fringe != 0.0)
      check(bdg_dsp::abs_real(real'(m.freq_corr_out) / 281474976710656.0 / fringe - 1.0) < 0.1,
            $sformatf(
            "closed loop: frequency correction %g cycles per clock, fringe %g",
            real'(m.freq_corr_out) / 281474976710656.0,
            fringe
            ));
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    checks = 0;
    errors = 0;
    iq_a.tvalid = 1'b0;
    iq_a.tuser = 1'b0;
    iq_b.tvalid = 1'b0;
    iq_b.tuser = 1'b0;
    if (scenario == "all" || scenario == "fixed") begin
      models();
      arithmetic();
      decisions();
      back_end();
      windows();
      input_side();
    end
    if (scenario == "all" || scenario == "channel") channel();
    if (scenario == "all" || scenario == "channel_pm") channel_pm();
    if (scenario == "all" || scenario == "channel_far") channel_far();
    if (scenario == "all" || scenario == "faults") faults();
    if (scenario == "all" || scenario == "loop") begin
      closed_loop(0.0);
      closed_loop(4e-6);
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
