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
    real value;
    bdg_sample_t a;
    bdg_sample_t b;
    bdg_sample_t out;

    // Lagrange weights at mu = 1/2 are -1/16, 9/16, 9/16, -1/16
    value = bdg_cmb_fixed::lagrange(0.0, 0.0, 1.0, 0.0, 0.5);
    check(near(value, 0.5625, 1e-12), $sformatf(
          "cubic at 1/2 on a unit tap x(1): %f, expected 0.5625", value));
    value = bdg_cmb_fixed::lagrange(1.0, 0.0, 0.0, 0.0, 0.5);
    check(near(value, -0.0625, 1e-12), $sformatf(
          "cubic at 1/2 on x(-1): %f, expected -0.0625", value));

    // mu = 1/4 on x(2): (mu + 1) mu (mu - 1) / 6 = -0.0390625
    value = bdg_cmb_fixed::lagrange(0.0, 0.0, 0.0, 1.0, 0.25);
    check(near(value, -0.0390625, 1e-12), $sformatf(
          "cubic at 1/4 on x(2): %f, expected -0.0390625", value));
    value = bdg_cmb_fixed::lagrange(3.0, 7.0, -2.0, 5.0, 0.0);
    check(near(value, 7.0, 1e-12), $sformatf("cubic at 0 gives x(0): %f", value));

    // A cubic polynomial is exact: p(t) = t^3 - 2 t + 1 at t = 0.3
    value = bdg_cmb_fixed::lagrange(2.0, 1.0, 0.0, 5.0, 0.3);
    check(near(value, 0.027 - 0.6 + 1.0, 1e-12), $sformatf(
          "cubic on t^3 - 2t + 1 at 0.3: %f, expected 0.427", value));

    // Output sums with 1.0 = 32768, rounded half up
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
    for (int source = 0; source < 3; source++)
      for (int enable = 0; enable < 2; enable++)
        for (int aligned = 0; aligned < 2; aligned++)
          for (int locked = 0; locked < 2; locked++) begin
            w.open(8'd7, bdg_cmb_source_e'(source), enable, aligned, locked);
            if (!enable) begin
              expect_used = CMB_SOURCE_A;
              expect_fallback = (source != 0);
            end else if (source == 2) begin
              expect_used = (aligned && locked) ? CMB_SOURCE_SUM : CMB_SOURCE_A;
              expect_fallback = !(aligned && locked);
            end else begin
              expect_used = bdg_cmb_source_e'(source);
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

    // The example of the record page: combination, aligned, not locked reads 0x48
    w.open(8'd3, CMB_SOURCE_SUM, 1'b1, 1'b1, 1'b0);
    w.close(32'sh0002_8000, 32'h4000_0000);
    w.words(words);
    check(
        words[0] == 32'h48 && words[1] == 32'h0002_8000 && words[2] == 32'h4000_0000 &&
              words[3] == 0,
        $sformatf("record words %08h %08h %08h %08h", words[0], words[1], words[2], words[3]));
  endtask

  // -------------------------------------------------------------------------
  // Lock rule on hand-made pairs
  // -------------------------------------------------------------------------

  task automatic lock_rule();
    bdg_cmb_be_model be;
    bdg_cmb_cfg_t cfg;
    bdg_cmb_block blk;
    int good_blocks;
    int locked_at;
    int unlocked_at;
    real a_re;
    real a_im;
    real turn;

    cfg = '0;
    cfg.ks_log2 = 4;
    cfg.kb_log2 = 2;
    cfg.lock_mag = 16'd8;
    cfg.lock_phase = 16'd2048;  // 1/32 cycle
    cfg.lock_count = 8'd3;
    cfg.unlock_count = 8'd2;
    be = new();
    be.set_cfg(cfg);
    locked_at   = -1;
    unlocked_at = -1;
    good_blocks = 0;

    // B = A for 5 blocks, then B = j A for 3 blocks, where R0 = sum A conj(j A) = -j sum |A|^2
    for (int n = 0; n < 8 * 64 + 1; n++) begin
      turn = 2.0 * bdg_dsp::pi() * real'((n * 7) % 16) / 16.0;
      a_re = $cos(turn);
      a_im = $sin(turn);
      if (n < 5 * 64) blk = be.pair(a_re, a_im, a_re, a_im, 1'b1);
      else blk = be.pair(a_re, a_im, -a_im, a_re, 1'b1);
      if (blk == null) continue;
      if (blk.good) good_blocks++;
      if (blk.lock_event) locked_at = blk.number;
      if (blk.unlock_event) unlocked_at = blk.number;
      if (blk.number == 0)
        check(near(blk.phase, 0.0, 1e-9) && near(blk.r0_re, 16.0, 1e-9), $sformatf(
              "B = A: phase %f cycles, R0 %f, expected 0 and 16", blk.phase, blk.r0_re));
      if (blk.number == 6)
        check(near(blk.phase, -0.25, 1e-9), $sformatf(
              "B = j A: phase %f cycles, expected -0.25", blk.phase));
    end
    check(good_blocks == 5, $sformatf("%0d good blocks, expected 5", good_blocks));
    check(locked_at == 2, $sformatf("locked after block %0d, expected 2 (third good)", locked_at));
    check(unlocked_at == 6, $sformatf(
          "unlocked after block %0d, expected 6 (second bad)", unlocked_at));
  endtask

  // -------------------------------------------------------------------------
  // Generator and input side together: B late by tau with fringe phase theta, lined up
  // -------------------------------------------------------------------------

  task automatic channel();
    bdg_air_cfg air;
    bdg_burst_gen gen;
    bdg_iq_driver iq;
    bdg_cmb_driver drv;
    bdg_cmb_in_model line;
    bdg_burst b;
    bdg_cmb_model_t m;
    real tau;
    real theta;
    int compared;
    real err;
    real worst;
    real level;
    int a_marks;
    int b_marks;
    int skew;
    bdg_tb_code code;

    void'($value$plusargs("skew=%d", skew));
    tau = 37.3125;
    theta = 0.15;
    air = new();
    air.noise_on = 0;
    gen = new(air, 11);
    code = new("tiny");
    code.codewords = 0;
    gen.add_code(code, 0);
    iq = new(iq_a, air, gen, 5);
    drv = new(iq_a, iq_b, air, gen, iq, 9);
    drv.b_noise_on = 0;
    drv.skew = skew;
    drv.jitter_max = 2;
    iq.jitter_max = 2;
    drv.mark_period = 400;
    drv.mark_first = 37;
    drv.chan_b.delay = tau;
    drv.chan_b.phase = theta;
    b = new();
    b.code_pick = 0;
    b.esn0_centi_db = 2000;
    gen.build(b);
    drv.start(10.0);
    gen.place(b, 600, 20000, 0.0);
    drv.add_burst(b);

    line = new(4096);
    line.set_enable(1);
    line.set_d_ref(100);
    m = '0;
    m.tau0 = 32'($rtoi(tau * 65536.0));
    m.theta0 = 32'($rtoi(theta * 4294967296.0));
    line.load(m);

    fork
      iq.run();
      drv.run();
    join_none
    repeat (6000) begin
      @(posedge clk);
      #0.5;
      line.step(iq_a.time_now, iq_a.tvalid, iq_a.tdata, iq_a.tuser, iq_b.tvalid, iq_b.tdata,
                iq_b.tuser);
      if (iq_a.tvalid && iq_a.tuser) a_marks++;
      if (iq_b.tvalid && iq_b.tuser) b_marks++;
    end
    disable fork;

    check(a_marks >= 3 && a_marks == b_marks, $sformatf("marks seen: A %0d, B %0d", a_marks, b_marks
          ));
    check(
        line.alignments == 1 && line.align_errors == 0, $sformatf(
        "alignments %0d, alignment errors %0d, expected 1 and 0", line.alignments, line.align_errors
        ));

    // Once aligned, B turned back by theta and read tau late matches A within the cubic's
    // error on a signal of 4 samples per symbol
    compared = 0;
    worst = 0.0;
    level = 0.0;
    foreach (line.pairs[k]) begin
      if (!line.pairs[k].b_ok) continue;
      level += real'(line.pairs[k].a_re) ** 2 + real'(line.pairs[k].a_im) ** 2;
      err = $sqrt((line.pairs[k].b_re - real'(line.pairs[k].a_re)) ** 2 +
                  (line.pairs[k].b_im - real'(line.pairs[k].a_im)) ** 2);
      if (err > worst) worst = err;
      compared++;
    end
    level = $sqrt(level / real'(compared > 0 ? compared : 1));
    check(compared > 1000, $sformatf("%0d pairs with B", compared));
    check(worst < 0.05 * level, $sformatf(
          "largest B - A error %.2f against an rms of %.1f", worst, level));
    $display("channel: skew %0d, %0d pairs, largest error %.2f, rms level %.1f", skew, compared,
             worst, level);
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
      lock_rule();
    end
    if (scenario == "all" || scenario == "channel") channel();
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
