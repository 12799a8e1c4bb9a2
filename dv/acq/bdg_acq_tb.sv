// Acquisition unit testbench; the case runs from +test=NAME
module bdg_acq_tb;
  import bdg_pkg::*;
  import bdg_acq_tb_pkg::*;

  localparam int MaxFft = 1024;
  localparam real ClockPeriod = 2.353;

  bdg_acq_tb_if tb ();
  bdg_acq_if ring ();
  bdg_cfg_if cfg ();
  bdg_evt_if evt ();

  bdg_acq #(
      .MAX_FFT(MaxFft)
  ) dut (
      .clk  (tb.clk),
      .rst_n(tb.rst_n),
      .ring (ring),
      .cfg  (cfg),
      .evt  (evt)
  );

  initial begin
    tb.clk = 1'b0;
    forever #(ClockPeriod / 2.0) tb.clk = ~tb.clk;
  end

  // Cycle count and watchdog
  longint watchdog_limit = 4_000_000;
  initial tb.cycle = 0;
  always @(posedge tb.clk) begin
    tb.cycle <= tb.cycle + 1;
    if (tb.cycle > watchdog_limit) $fatal(1, "watchdog: %0d clocks without finishing", tb.cycle);
  end

  bdg_rng rng;
  bdg_acq_gen gen;
  bdg_acq_model model;
  bdg_acq_ring ring_model;
  bdg_acq_scoreboard scoreboard;
  bdg_acq_grouping grouping;
  bdg_acq_pm_check pm_check;

  int sanity_checks;
  longint last_job_cycle;
  longint reset_release_cycle;
  int sanity_errors;
  int detections;
  int jobs_run;
  real freq_error_sum;
  int freq_error_count;

  bit [23:0] pre_poly = 24'h00B400;
  bit [23:0] pre_seed = 24'h00ACE1;

  // Carrier mode of the next jobs; pm_cycles goes to the descriptor unclamped
  bit pm_mode = 0;
  int pm_cycles = 4;
  real pm_index = 1.2;
  real pm_amplitude = 400.0;

  int pm_pass_straddles;

  function automatic void sanity_fail(string text);
    sanity_errors++;
    $error("acq sanity: %s", text);
  endfunction

  // Random descriptor with the acquisition settings of the case
  function automatic bdg_desc_t make_desc(int preamble_len, int seg_len, int fft_log2, int win_sym,
                                          int bin_limit, int alpha, real freq_bins);
    bit [$bits(bdg_desc_t)-1:0] raw;
    bdg_desc_t desc;
    real scale;
    for (int b = 0; b < $bits(bdg_desc_t); b += 32) raw[b+:32] = 32'(rng.next());
    desc = raw;
    desc.kind = DESC_START;
    desc.skip = 1'b0;
    desc.acq = '0;
    desc.prof.acq.preamble_len = 14'(preamble_len);
    desc.prof.acq.seg_len = 7'(seg_len);
    desc.prof.acq.fft_log2 = 4'(fft_log2);
    desc.prof.acq.win_sym = 11'(win_sym);
    desc.prof.acq.bin_limit = 10'(bin_limit);
    desc.prof.acq.cfar_alpha = 16'(alpha);
    scale = 4294967296.0 / real'((1 << fft_log2) * seg_len);
    desc.prof.acq.freq_scale = 32'(longint'(scale + 0.5));
    desc.prof.carrier.mode = pm_mode ? CARRIER_PM : CARRIER_PSK;
    desc.prof.carrier.sc_cycles = SC_CYCLES_W'(pm_cycles);
    desc.prof.sample_period = 32'(rng.range(1 << 16, 200 << 16));
    return desc;
  endfunction

  function automatic int clamped_cycles();
    return (pm_cycles < 1) ? 1 : (pm_cycles > SC_CYCLES_MAX) ? SC_CYCLES_MAX : pm_cycles;
  endfunction

  // Preamble length in the lanes' units: symbols, or Pc chips in PM mode
  function automatic int pattern_len(int preamble_len);
    longint chips;
    if (!pm_mode) return preamble_len;
    chips = 2 * longint'(clamped_cycles()) * preamble_len;
    return (chips > PM_CHIPS_MAX) ? PM_CHIPS_MAX : int'(chips);
  endfunction

  task automatic reset_unit(int clocks);
    @(posedge tb.clk);
    tb.rst_n <= 1'b0;
    scoreboard.expected.delete();
    repeat (clocks) begin
      @(posedge tb.clk);
      if (ring.job_ready !== 1'b0 || ring.req_valid !== 1'b0 || ring.rd_ready !== 1'b0 ||
          ring.res_valid !== 1'b0 || evt.detected !== 1'b0)
        sanity_fail($sformatf(
                    "in reset: job_ready %b req_valid %b rd_ready %b res_valid %b detected %b",
                    ring.job_ready,
                    ring.req_valid,
                    ring.rd_ready,
                    ring.res_valid,
                    evt.detected
                    ));
      sanity_checks++;
    end
    tb.rst_n <= 1'b1;
    reset_release_cycle = tb.cycle + 1;
  endtask

  task automatic check_first_clock();
    sanity_checks++;
    if (last_job_cycle != reset_release_cycle)
      sanity_fail($sformatf(
                  "job offered in the first clock after reset was taken %0d clocks late",
                  last_job_cycle - reset_release_cycle
                  ));
  endtask

  bdg_desc_t model_result;

  // One job from window build to result; wait_result = 0 returns after the job is taken
  task automatic run_job(int preamble_len, int seg_len, int fft_log2, int win_sym, int bin_limit,
                         int alpha, bit present, real start, real freq_bins, real esn0_db,
                         bit noiseless, int stored_extra, bit wait_result = 1,
                         bit check_position = 1, bit model_only = 0);
    bdg_desc_t desc;
    bdg_desc_t want;
    int passes;
    int length;
    int results_before;
    real freq_cycles;
    real error_bins;
    real float_amp;
    int fft_size;
    int chips;
    longint wait_start;

    fft_size = 1 << fft_log2;
    desc = make_desc(preamble_len, seg_len, fft_log2, win_sym, bin_limit, alpha, freq_bins);
    passes = win_sym >> 5;
    if (passes < 1) passes = 1;
    if (passes > 32) passes = 32;
    chips  = pattern_len(preamble_len);
    length = 64 * passes + 2 * chips + 64 + stored_extra;
    if (length < 1) length = 1;

    gen.present = present;
    gen.start = start;
    gen.preamble_len = preamble_len;
    gen.freq = freq_bins / real'(fft_size * seg_len);
    gen.phase = rng.uniform_range(-3.14159, 3.14159);
    gen.poly = pre_poly;
    gen.seed = pre_seed;
    gen.pm = pm_mode;
    gen.sc_cycles = clamped_cycles();
    gen.pm_index = pm_index;
    if (pm_mode) gen.amplitude = pm_amplitude;
    if (noiseless) gen.noise_sigma = 0.0;
    else if (pm_mode) gen.set_pm_esf_n0(esn0_db);
    else gen.set_esn0(esn0_db);

    // Noise of a PM job is kept to 572.5 LSB per rail, as in the target, so that it is not
    // clipped at large Nsc
    if (pm_mode && gen.pm_sigma() > 572.5) gen.amplitude = gen.amplitude * 572.5 / gen.pm_sigma();
    gen.make(length);

    model.search(desc, pre_poly, pre_seed, gen.window_i, gen.window_q, 1, want);
    model_result = want;
    if (model_only) return;
    scoreboard.expected.push_back(want);
    ring_model.load(gen.window_i, gen.window_q, length, chips, passes);
    ring_model.written_at_start = rng.range(0, 64);

    // Job, then a new LFSR setting at once to show the unit latched the old one
    cfg.cfg.pre_poly <= pre_poly;
    cfg.cfg.pre_seed <= pre_seed;
    ring.job_desc <= desc;
    ring.job_valid <= 1'b1;
    results_before = scoreboard.results;
    wait_start = tb.cycle;
    do begin
      @(posedge tb.clk);
      if (tb.cycle - wait_start > 2000)
        $fatal(
            1,
            "watchdog: job (P=%0d L=%0d N=%0d W=%0d) not taken after 2000 clocks",
            preamble_len,
            seg_len,
            fft_size,
            win_sym
        );
    end while (!(ring.job_ready && tb.rst_n));
    ring.job_valid <= 1'b0;
    last_job_cycle = tb.cycle;
    ring.job_desc <= make_desc(256, 8, 6, 32, 0, 0, 0.0);
    cfg.cfg.pre_poly <= 24'(rng.next());
    cfg.cfg.pre_seed <= 24'(rng.next());
    jobs_run++;
    if (!wait_result) return;
    wait_start = tb.cycle;
    while (scoreboard.results == results_before) begin
      @(posedge tb.clk);
      if (tb.cycle - wait_start > 4 * (passes * (2 * chips + 65 * fft_size + 124) +
                                       length * 5) + 20000)
        $fatal(
            1,
            "watchdog: no result for job (P=%0d L=%0d N=%0d W=%0d) after %0d clocks",
            preamble_len,
            seg_len,
            fft_size,
            win_sym,
            tb.cycle - wait_start
        );
    end

    // Model against a floating-point DFT on every 16th hypothesis
    sanity_checks++;
    if (model.fft_max_error > real'(fft_log2))
      sanity_fail($sformatf(
                  "the specified FFT is %0.2f LSB away from the DFT / N (N=%0d), more than m = %0d",
                  model.fft_max_error,
                  fft_size,
                  fft_log2
                  ));

    // Peak amplitude against the floating-point DFT of the model's own segment sums
    float_amp = model.float_peak_amplitude();
    sanity_checks++;
    if (want.acq.amplitude > float_amp + fft_log2 + 1.0 ||
        want.acq.amplitude < float_amp - fft_log2 - 1.0)
      sanity_fail($sformatf(
                  "peak amplitude %0d against the DFT's %0.2f", want.acq.amplitude, float_amp));

    if (pm_mode) pm_check.check_job(want, present && check_position, start);

    if (want.acq.detect) detections++;
    if (!pm_mode && present && check_position && want.acq.detect) begin
      freq_cycles = real'(want.acq.freq) / 4294967296.0;
      error_bins  = (freq_cycles - gen.freq) * fft_size * seg_len;
      freq_error_sum += error_bins * error_bins;
      freq_error_count++;
      sanity_checks++;
      if (error_bins > 0.5 || error_bins < -0.5 ||
          real'(want.acq.index) + want.acq.index_frac / 256.0 > start + 1.0 ||
          real'(want.acq.index) + want.acq.index_frac / 256.0 < start - 1.0)
        sanity_fail($sformatf(
                    "estimate of the model: index %0d+%0d/256 for %0.2f, freq error %0.3f bins",
                    want.acq.index,
                    want.acq.index_frac,
                    start,
                    error_bins
                    ));
    end
    $display(
        "job %0d: P=%0d L=%0d N=%0d W=%0d B=%0d start=%0.2f f=%0.3f bins -> detect %0d h%0d b%0d frac_t %0d frac_f %0d peak %0d noise %0d, %0d clocks with ring wait %0d",
        jobs_run, preamble_len, seg_len, fft_size, win_sym, bin_limit, start, freq_bins,
        want.acq.detect, want.acq.peak_hyp, want.acq.peak_bin, model.frac_t, model.frac_f,
        want.acq.peak, want.acq.noise, scoreboard.result_cycle[$], scoreboard.result_wait[$]);
  endtask

  // Job with skip set, otherwise random, returned with acq clear and no ring read
  task automatic run_skip_job(bit wait_result = 1);
    bit [$bits(bdg_desc_t)-1:0] raw;
    bdg_desc_t desc;
    bdg_desc_t want;
    int results_before;
    longint wait_start;

    for (int b = 0; b < $bits(bdg_desc_t); b += 32) raw[b+:32] = 32'(rng.next());
    desc = raw;
    desc.kind = DESC_START;
    desc.skip = 1'b1;
    want = desc;
    want.acq = '0;
    scoreboard.expected.push_back(want);

    ring.job_desc  <= desc;
    ring.job_valid <= 1'b1;
    results_before = scoreboard.results;
    wait_start = tb.cycle;
    do begin
      @(posedge tb.clk);
      if (tb.cycle - wait_start > 2000)
        $fatal(1, "watchdog: skipped job (burst %0d) not taken after 2000 clocks", desc.burst_id);
    end while (!(ring.job_ready && tb.rst_n));
    ring.job_valid <= 1'b0;
    last_job_cycle = tb.cycle;
    ring.job_desc <= make_desc(256, 8, 6, 32, 0, 0, 0.0);
    jobs_run++;
    if (!wait_result) return;

    // No read until the result is taken
    wait_start = tb.cycle;
    while (scoreboard.results == results_before) begin
      @(posedge tb.clk);
      sanity_checks++;
      if (ring.req_valid !== 1'b0 || ring.rd_ready !== 1'b0)
        sanity_fail($sformatf(
                    "skipped job (burst %0d): expected no read, seen req_valid %b rd_ready %b",
                    desc.burst_id,
                    ring.req_valid,
                    ring.rd_ready
                    ));
      if (tb.cycle - wait_start > 2000)
        $fatal(
            1, "watchdog: no result for skipped job (burst %0d) after 2000 clocks", desc.burst_id
        );
    end
    sanity_checks++;
    if (scoreboard.result_cycle[$] != 1)
      sanity_fail($sformatf(
                  "skipped job (burst %0d): expected res_valid 1 clock after the job, seen %0d",
                  desc.burst_id,
                  scoreboard.result_cycle[$]
                  ));
    $display("job %0d: skipped, burst %0d flags %b, result after %0d clocks", jobs_run,
             desc.burst_id, desc.flags, scoreboard.result_cycle[$]);
  endtask

  // Job offered in the first clock after reset; the dropped job must have left no result
  task automatic job_after_reset(string point, int results_before);
    real start;
    real freq_bins;
    start = rng.uniform_range(0.0, 63.0);
    freq_bins = rng.uniform_range(-5.0, 5.0);
    run_job(256, pm_mode ? 16 : 8, pm_mode ? 8 : 6, 32, pm_mode ? 127 : 31, 2000, 1, start,
            freq_bins, 0.0, 0, 0);
    check_first_clock();
    check_time();
    sanity_checks++;
    if (scoreboard.results != results_before + 1)
      sanity_fail($sformatf(
                  "reset in %s: expected 1 result (the next job's), seen %0d",
                  point,
                  scoreboard.results - results_before
                  ));
  endtask

  // Acquisition time of the last result against the specified formula, which is exact
  function automatic void check_time();
    longint expected;
    longint seen;
    expected = model.acq_time(scoreboard.result_wait[$]);
    seen = scoreboard.result_cycle[$];
    sanity_checks++;
    if (seen != expected)
      sanity_fail($sformatf(
                  "time: P=%0d N=%0d passes=%0d ring wait %0d: expected res_valid %0d clocks after the job, seen %0d",
                  model.preamble_len,
                  model.fft_size,
                  model.passes,
                  scoreboard.result_wait[$],
                  expected,
                  seen
                  ));
  endfunction

  // Requirement's acquisition case: P = 1,024, L = 16, N = 128, W = 64 and B = 63 at -10 dB
  localparam int TargetPreamble = 1024;
  localparam int TargetSegment = 16;
  localparam int TargetFftLog2 = 7;
  localparam int TargetWindow = 64;
  localparam int TargetBinLimit = 63;
  localparam real TargetEsn0 = -10.0;
  localparam real TargetAmplitude = 256.0;
  localparam real DesignFalseAlarm = 0.001;

  // Threshold for the design false-alarm rate if every searched cell were an independent
  // exponential cell: C exp(-alpha / 256) = DesignFalseAlarm
  function automatic int target_alpha();
    real cells;
    cells = real'(2 * TargetWindow) * real'(2 * TargetBinLimit + 1);
    return int'($floor(256.0 * $ln(cells / DesignFalseAlarm) + 0.5));
  endfunction

  // Shaped stimulus against its own mapping. Noiseless and without a carrier offset, it must
  // match the ideal raised-cosine window within the truncated matched filter's ISI (5.5 LSB at
  // worst) plus rounding. We leave the offset out because at the bin limit it really does move
  // the half-symbol samples by some 30 LSB, though the symbol instants lose only 0.03 dB. Noise
  // alone must show the computed variance and half-symbol correlation, and symbol-spaced
  // samples must be uncorrelated, because the correlator adds exactly those.
  task automatic check_shaped_stimulus();
    int length;
    int shaped_i[];
    int shaped_q[];
    int worst;
    real power;
    real half_lag;
    real symbol_lag;
    real sigma;
    int count;

    length = 64 * (TargetWindow >> 5) + 2 * TargetPreamble + 64;
    gen.preamble_len = TargetPreamble;
    gen.poly = pre_poly;
    gen.seed = pre_seed;
    gen.present = 1;
    gen.noise_sigma = 0.0;
    gen.start = 40.25;
    gen.freq = 0.0;
    gen.phase = 0.7;
    gen.make(length);
    shaped_i   = gen.window_i;
    shaped_q   = gen.window_q;
    gen.shaped = 0;
    gen.make(length);
    gen.shaped = 1;
    worst = 0;
    for (int s = 41; s < 40 + 2 * (TargetPreamble - 16); s++) begin
      if (shaped_i[s] - gen.window_i[s] > worst) worst = shaped_i[s] - gen.window_i[s];
      if (gen.window_i[s] - shaped_i[s] > worst) worst = gen.window_i[s] - shaped_i[s];
      if (shaped_q[s] - gen.window_q[s] > worst) worst = shaped_q[s] - gen.window_q[s];
      if (gen.window_q[s] - shaped_q[s] > worst) worst = gen.window_q[s] - shaped_q[s];
    end

    gen.present = 0;
    gen.set_esn0(TargetEsn0);
    power = 0.0;
    half_lag = 0.0;
    symbol_lag = 0.0;
    count = 0;
    repeat (8) begin
      gen.make(length);
      for (int s = 0; s + 2 < length; s++) begin
        power += gen.window_i[s] * gen.window_i[s] + gen.window_q[s] * gen.window_q[s];
        half_lag += gen.window_i[s] * gen.window_i[s+1] + gen.window_q[s] * gen.window_q[s+1];
        symbol_lag += gen.window_i[s] * gen.window_i[s+2] + gen.window_q[s] * gen.window_q[s+2];
        count += 2;
      end
    end
    sigma = $sqrt(power / count);
    $display(
        "front-end stimulus: noiseless window within %0d LSB of the ideal one, noise %0.1f LSB per rail, correlation %0.3f at half a symbol and %0.3f at one symbol",
        worst, sigma, half_lag / power, symbol_lag / power);
    sanity_checks += 4;
    if (worst > 8)
      sanity_fail($sformatf("shaped noiseless window %0d LSB away from the ideal one", worst));
    if (sigma > 1.05 * gen.shaped_sigma() || sigma < 0.95 * gen.shaped_sigma())
      sanity_fail($sformatf(
                  "shaped noise %0.1f LSB per rail, %0.1f computed", sigma, gen.shaped_sigma()));
    if (half_lag / power > gen.shaped_correlation() + 0.05 ||
        half_lag / power < gen.shaped_correlation() - 0.05)
      sanity_fail($sformatf(
                  "shaped noise correlation %0.3f at half a symbol, %0.3f computed",
                  half_lag / power,
                  gen.shaped_correlation()
                  ));
    if (symbol_lag / power > 0.05 || symbol_lag / power < -0.05)
      sanity_fail($sformatf("shaped noise correlation %0.3f at one symbol", symbol_lag / power));
  endtask

  // Trials of the target case, each judged on the unit's own result
  task automatic run_target(bit present, int trial_count, output int detected, output int located,
                            output real freq_error_square);
    bdg_desc_t result;
    real start;
    real freq_bins;
    real position;
    real error_bins;
    int alpha;

    alpha = target_alpha();
    gen.amplitude = TargetAmplitude;
    gen.shaped = 1;
    gen.set_esn0(TargetEsn0);
    $display(
        "front-end input: Es/N0 %0.2f dB, symbol instant %0.1f LSB, noise %0.1f LSB per rail, half-symbol correlation %0.3f, matched-filter loss %0.3f dB",
        TargetEsn0, TargetAmplitude, gen.shaped_sigma(), gen.shaped_correlation(),
        -gen.shaped_loss_db());
    check_shaped_stimulus();
    ring_model.writer_pace = 0;
    watchdog_limit = tb.cycle + longint'(trial_count) * 25_000 + 100_000;
    detected = 0;
    located = 0;
    freq_error_square = 0.0;
    for (int trial = 0; trial < trial_count; trial++) begin
      start = present ? rng.uniform_range(0.0, real'(2 * TargetWindow - 1)) : 0.0;
      freq_bins = present ? rng.uniform_range(-real'(TargetBinLimit), real'(TargetBinLimit)) : 0.0;
      run_job(TargetPreamble, TargetSegment, TargetFftLog2, TargetWindow, TargetBinLimit, alpha,
              present, start, freq_bins, TargetEsn0, 0, 0, 1, 0);
      result = scoreboard.seen[$];
      if (!result.acq.detect) continue;
      detected++;
      if (!present) continue;

      position = real'(result.acq.index) + real'(result.acq.index_frac) / 256.0;
      if (position > start + 1.0 || position < start - 1.0) begin
        $display("trial %0d: detected at %0.2f samples for a start at %0.2f", trial, position,
                 start);
        continue;
      end
      located++;
      error_bins = real'(result.acq.freq) / 4294967296.0 *
          real'(TargetSegment << TargetFftLog2) - freq_bins;
      freq_error_square += error_bins * error_bins;
    end
  endtask

  // Feature's acquisition case: Nsc = 4, P = 1,024 (8,192 chips), m = 1.2 rad, L = 32,
  // N = 512, W = 64 chips and B = 255 at Es_f/N0 = -10 dB
  localparam int PmTargetCycles = 4;
  localparam int PmTargetPreamble = 1024;
  localparam int PmTargetSegment = 32;
  localparam int PmTargetFftLog2 = 9;
  localparam int PmTargetWindow = 64;
  localparam int PmTargetBinLimit = 255;
  localparam real PmTargetIndex = 1.2;
  localparam real PmTargetEsfN0 = -10.0;
  localparam real PmTargetNoise = 572.5;
  localparam int PmPhaseNoiseless = 182;
  localparam real PmNoisyEsfN0 = 0.0;

  // Noiseless timing tolerance in samples. The data transitions bias the arctangent by up to
  // about 0.105 / Nsc samples through the front end's PM filter (theory_acq_pm_timing), and
  // 1/32 sample is left for rounding.
  function automatic real pm_noiseless_tolerance(int cycles);
    return 1.0 / 32.0 + 1.0 / (8.0 * real'(cycles));
  endfunction

  // Noise adds 1 / (pi sqrt(P Es_f/N0)) samples of standard deviation to the arctangent, 0.035
  // at 0 dB with the 3.9 dB of a carrier at the bin limit, and we allow a little over four times
  // that on top of the bias
  localparam real PmNoiseTiming = 0.15;

  // PM sweep profiles: P = 256 symbols, 2 Nsc P chips, L giving half the FFT's segments
  task automatic pm_profile(int cycles, output int preamble_len, output int seg_len,
                            output int fft_log2, output int bin_limit);
    preamble_len = 256;
    case (cycles)
      1: begin
        seg_len  = 8;
        fft_log2 = 7;
      end
      16: begin
        seg_len  = 64;
        fft_log2 = 8;
      end
      default: begin
        seg_len  = 16;
        fft_log2 = 8;
      end
    endcase
    while ((2 * pattern_len(preamble_len) / seg_len) > (1 << fft_log2)) seg_len = 2 * seg_len;
    bin_limit = (1 << (fft_log2 - 1)) - 1;
  endtask

  // Chip offset in sixteenths of a chip, noiseless with the carrier on a bin, then noisy
  task automatic run_pm_sweep(int cycles);
    int  preamble_len;
    int  seg_len;
    int  fft_log2;
    int  bin_limit;
    real base;
    pm_mode   = 1;
    pm_cycles = cycles;
    pm_profile(cycles, preamble_len, seg_len, fft_log2, bin_limit);
    base = real'(rng.range(4, 40));
    pm_check.phase_tolerance = PmPhaseNoiseless;
    for (int job = 0; job < 20; job++) begin
      bit  noisy;
      real start;
      real freq_bins;
      noisy = (job >= 16);
      if (noisy) begin
        start = rng.uniform_range(0.0, 62.0);
        freq_bins = rng.uniform_range(-real'(bin_limit), real'(bin_limit));
      end else begin
        start = base + 2.0 * real'(job) / 16.0;
        freq_bins = real'(int'(rng.range(0, bin_limit)) - bin_limit / 2);
      end
      pm_check.timing_tolerance = pm_noiseless_tolerance(cycles) + (noisy ? PmNoiseTiming : 0.0);
      pm_check.check_phase = !noisy;
      run_job(preamble_len, seg_len, fft_log2, 32, bin_limit, 2000, 1, start, freq_bins,
              noisy ? PmNoisyEsfN0 : 0.0, !noisy, 0);
    end
    sanity_checks++;
    if (pm_check.checked != 20)
      sanity_fail($sformatf("%0d of 20 sweep jobs were detected and checked", pm_check.checked));
    $display("PM sweep at Nsc = %0d: worst timing error %0.4f samples, worst phase error %0d units",
             cycles, pm_check.timing_worst, pm_check.phase_worst);
  endtask

  // Preamble whose peak pair straddles two passes, and the first and last hypotheses
  task automatic run_pm_boundary();
    real starts[12];
    int preamble_len;
    int seg_len;
    int fft_log2;
    int bin_limit;
    pm_mode   = 1;
    pm_cycles = 4;
    pm_profile(4, preamble_len, seg_len, fft_log2, bin_limit);
    pm_check.phase_tolerance = PmPhaseNoiseless;
    starts = '{62.5, 63.0, 63.25, 63.5, 63.75, 64.0, 64.5, 0.0, 1.0, 127.0, 127.5, 128.25};
    foreach (starts[j]) begin
      bit  noisy;
      real freq_bins;
      noisy = (j == 11);
      freq_bins = (j < 10) ? real'(int'(rng.range(0, 40)) - 20) : (j == 10) ? 7.0 : -3.4;
      pm_check.timing_tolerance = pm_noiseless_tolerance(4) + (noisy ? PmNoiseTiming : 0.0);
      pm_check.check_phase = !noisy;
      run_job(preamble_len, seg_len, fft_log2, (j < 10) ? 64 : 96, bin_limit, 2000, 1, starts[j],
              freq_bins, 0.0, !noisy, 0);
      if (model.peak_hyp == ((j < 10) ? 63 : 127)) pm_pass_straddles++;
    end
    sanity_checks += 2;
    if (pm_pass_straddles < 3)
      sanity_fail($sformatf("only %0d peak pairs straddled two passes", pm_pass_straddles));
    if (pm_check.checked != 12)
      sanity_fail($sformatf("%0d of 12 boundary jobs were detected and checked", pm_check.checked));
    $display("PM pass boundaries: %0d peak pairs across passes, worst timing error %0.4f samples",
             pm_pass_straddles, pm_check.timing_worst);
  endtask


  // Threshold for the design false-alarm rate if every searched pair cell were an independent
  // sum of two exponential cells: C (1 + 2a) exp(-2a) = DesignFalseAlarm, alpha = 256 a
  function automatic int pm_target_alpha();
    real cells;
    real low;
    real high;
    real middle;
    cells = real'(2 * PmTargetWindow - 1) * real'(2 * PmTargetBinLimit + 1);
    low   = 1.0;
    high  = 100.0;
    repeat (60) begin
      middle = (low + high) / 2.0;
      if (cells * (1.0 + 2.0 * middle) * $exp(-2.0 * middle) > DesignFalseAlarm) low = middle;
      else high = middle;
    end
    return int'($floor(256.0 * high + 0.5));
  endfunction

  // PM stimulus against its own mapping: noiseless, the data arm at the on-time samples must
  // hold the fundamental's peak and the carrier arm cos m, within the loss at the symbol
  // boundaries; noise alone must show the computed variance
  task automatic check_pm_stimulus();
    int length;
    real chips[];
    real data;
    real carrier;
    real power;
    real sigma;
    int count;

    length = 64 * (PmTargetWindow >> 5) + 2 * pattern_len(PmTargetPreamble) + 64;
    gen.present = 1;
    gen.noise_sigma = 0.0;
    gen.start = 40.0;
    gen.freq = 0.0;
    gen.phase = 0.0;
    gen.make(length);
    gen.pm_chip_values(chips);
    data = 0.0;
    carrier = 0.0;
    for (int n = 0; n < pattern_len(PmTargetPreamble); n++) begin
      data += chips[n] * gen.window_q[40+2*n];
      carrier += gen.window_i[40+2*n];
    end
    data = data / pattern_len(PmTargetPreamble);
    carrier = carrier / pattern_len(PmTargetPreamble);

    gen.present = 0;
    gen.set_pm_esf_n0(PmTargetEsfN0);
    power = 0.0;
    count = 0;
    repeat (2) begin
      gen.make(length);
      for (int s = 0; s < length; s++) begin
        power += gen.window_i[s] * gen.window_i[s] + gen.window_q[s] * gen.window_q[s];
        count += 2;
      end
    end
    sigma = $sqrt(power / count);
    gen.present = 1;
    $display(
        "PM stimulus: data arm %0.1f LSB per on-time chip against a fundamental peak of %0.1f, carrier %0.1f LSB against %0.1f, noise %0.1f LSB per rail against %0.1f",
        data, gen.pm_chip_peak(), carrier, gen.amplitude * $cos(gen.pm_index), sigma,
        gen.pm_sigma());
    sanity_checks += 3;
    if (data > 1.01 * gen.pm_chip_peak() || data < 0.97 * gen.pm_chip_peak())
      sanity_fail($sformatf("PM data arm %0.1f LSB, fundamental %0.1f", data, gen.pm_chip_peak()));
    if (carrier > gen.amplitude * $cos(
            gen.pm_index
        ) + 1.0 || carrier < gen.amplitude * $cos(
            gen.pm_index
        ) - 1.0)
      sanity_fail($sformatf("PM carrier arm %0.1f LSB", carrier));
    if (sigma > 1.05 * gen.pm_sigma() || sigma < 0.95 * gen.pm_sigma())
      sanity_fail($sformatf("PM noise %0.1f LSB per rail, %0.1f computed", sigma, gen.pm_sigma()));
  endtask

  // Trials of the PM target, each judged on the unit's own result. A detection counts when the
  // carrier unit's grouping search, modelled on a second window, ends on the right chip
  // grouping from the unit's timing.
  task automatic run_pm_target(bit present, int trial_count, output int detected,
                               output int located, output int regrouped,
                               output real freq_error_square);
    bdg_desc_t result;
    real start;
    real freq_bins;
    real position;
    real error_bins;
    int shift;
    int alpha;

    alpha = pm_target_alpha();
    pm_mode = 1;
    pm_cycles = PmTargetCycles;
    pm_index = PmTargetIndex;
    gen.pm = 1;
    gen.sc_cycles = PmTargetCycles;
    gen.pm_index = PmTargetIndex;
    gen.preamble_len = PmTargetPreamble;
    gen.poly = pre_poly;
    gen.seed = pre_seed;
    gen.amplitude = 1.0;
    gen.set_pm_esf_n0(PmTargetEsfN0);
    gen.amplitude = PmTargetNoise / gen.pm_sigma();
    pm_amplitude = gen.amplitude;

    // The CORDIC bounds are left to the other PM tests, so that these figures stand alone
    pm_check.check_cordic = 0;
    $display(
        "PM input: Es_f/N0 %0.2f dB (Es/N0 %0.2f dB), Nsc %0d, m %0.2f rad, envelope %0.1f LSB, on-time data arm %0.1f LSB, carrier %0.1f LSB, noise %0.1f LSB per rail, alpha %0d/256",
        PmTargetEsfN0, gen.pm_esn0_db(PmTargetEsfN0), PmTargetCycles, PmTargetIndex, gen.amplitude,
        gen.pm_chip_peak(), gen.amplitude * $cos(PmTargetIndex), gen.pm_sigma(), alpha);
    check_pm_stimulus();
    ring_model.writer_pace = 0;
    watchdog_limit = tb.cycle + longint'(trial_count) * 120_000 + 200_000;
    detected = 0;
    located = 0;
    regrouped = 0;
    freq_error_square = 0.0;
    for (int trial = 0; trial < trial_count; trial++) begin
      start = present ? rng.uniform_range(0.0, real'(2 * PmTargetWindow - 1)) : 0.0;
      freq_bins = present ? rng.uniform_range(-real'(PmTargetBinLimit), real'(PmTargetBinLimit)) :
          0.0;
      run_job(PmTargetPreamble, PmTargetSegment, PmTargetFftLog2, PmTargetWindow, PmTargetBinLimit,
              alpha, present, start, freq_bins, PmTargetEsfN0, 0, 0, 1, 0);
      result = scoreboard.seen[$];
      if (!result.acq.detect) continue;
      detected++;
      if (!present) continue;

      position = real'(result.acq.index) + real'(result.acq.index_frac) / 256.0;
      shift = int'($floor((position - start) / 2.0 + 0.5));
      if (shift != 0) regrouped++;
      grouping.load(gen, PmTargetPreamble);
      if (!grouping.corrects(shift)) begin
        $display(
            "trial %0d: detected at %0.2f samples for a start at %0.2f, %0d chips off, grouping search fails",
            trial, position, start, shift);
        continue;
      end
      located++;
      error_bins = real'(result.acq.freq) / 4294967296.0 *
          real'(PmTargetSegment << PmTargetFftLog2) - freq_bins;
      freq_error_square += error_bins * error_bins;
    end
  endtask

  // PM CFAR window sweep: P = 256, L and the FFT as in the top-level PM profiles, B = 8 and
  // m = 0.8 rad. Every window gets model trials with a burst and without, and its first
  // rtl_trials of each kind also run on the unit, whose results the scoreboard holds to the
  // model's bit for bit.
  localparam int WindowBinLimit = 8;
  localparam real WindowIndex = 0.8;
  localparam int WindowNoiseless = 20;
  int pm_windows[4] = '{32, 64, 128, 256};

  task automatic run_pm_window(int cycles, int trial_count, int rtl_trials, real esf_db, int alpha,
                               output int detected[4], output int false_alarms[4]);
    int preamble_len;
    int seg_len;
    int fft_log2;
    int chips;
    pm_mode = 1;
    pm_cycles = cycles;
    pm_index = WindowIndex;
    pm_amplitude = 400.0;
    preamble_len = 256;
    chips = pattern_len(preamble_len);
    seg_len = 8;
    fft_log2 = 6;
    while (seg_len * (1 << fft_log2) < chips) begin
      if (fft_log2 < 7) fft_log2++;
      else seg_len = 2 * seg_len;
    end
    pm_check.check_cordic = 0;
    ring_model.writer_pace = 0;
    watchdog_limit = tb.cycle + longint'(rtl_trials) * 2 * 8 * 60_000 + 200_000;

    foreach (pm_windows[w]) begin
      real ratio_sum;
      real ratio_low;
      real ratio_high;
      real limit_low;
      int  window;
      window = pm_windows[w];
      detected[w] = 0;
      false_alarms[w] = 0;
      ratio_sum = 0.0;
      ratio_low = -1.0;
      ratio_high = 0.0;

      // Noiseless bursts give the ratio's ceiling, which higher SNR approaches from below
      limit_low = -1.0;
      for (int trial = 0; trial < WindowNoiseless; trial++) begin
        real ratio;
        run_job(preamble_len, seg_len, fft_log2, window, WindowBinLimit, alpha, 1,
                rng.uniform_range(0.0, real'(2 * window - 1)), rng.uniform_range(
                -real'(WindowBinLimit), real'(WindowBinLimit)), 0.0, 1, 0, 1, 0, 1);
        ratio = real'(model.cells) * real'(model.peak_mag) /
            (real'(model.mag_sum - model.hood) * real'(alpha) / 256.0);
        if (limit_low < 0.0 || ratio < limit_low) limit_low = ratio;
      end

      for (int trial = 0; trial < 2 * trial_count; trial++) begin
        bit  present;
        bit  on_unit;
        real start;
        real freq_bins;
        real position;
        real ratio;
        int  shift;
        present = (trial < trial_count);
        on_unit = ((present ? trial : trial - trial_count) < rtl_trials);
        start = present ? rng.uniform_range(0.0, real'(2 * window - 1)) : 0.0;
        freq_bins = present ? rng.uniform_range(-real'(WindowBinLimit), real'(WindowBinLimit)) :
            0.0;
        run_job(preamble_len, seg_len, fft_log2, window, WindowBinLimit, alpha, present, start,
                freq_bins, esf_db, 0, 0, 1, 0, !on_unit);
        if (!present) begin
          if (model_result.acq.detect) false_alarms[w]++;
          continue;
        end

        // Peak over the mean noise pair cell, in units of alpha
        ratio = real'(model.cells) * real'(model.peak_mag) /
            (real'(model.mag_sum - model.hood) * real'(alpha) / 256.0);
        ratio_sum += ratio;
        if (ratio_low < 0.0 || ratio < ratio_low) ratio_low = ratio;
        if (ratio > ratio_high) ratio_high = ratio;
        if (!model_result.acq.detect) continue;
        position = real'(model_result.acq.index) + real'(model_result.acq.index_frac) / 256.0;
        shift = int'($floor((position - start) / 2.0 + 0.5));
        if (shift >= -2 && shift <= 2) detected[w]++;
      end
      $display(
          "PM window N=%0d W=%0d chips (%0d per subcarrier cycle): detected %0d of %0d within two chips, false alarms %0d of %0d, CFAR ratio over alpha mean %0.2f min %0.2f max %0.2f, noiseless min %0.2f",
          cycles, window, window / cycles, detected[w], trial_count, false_alarms[w], trial_count,
          ratio_sum / trial_count, ratio_low, ratio_high, limit_low);
    end
  endtask

  // Trial shards. With +shards=N and +shard=I a target case runs its share I of the trials
  // and writes the tallies into +shard_dir; with +shards=N alone it runs no trials, reads the
  // N tallies and judges the target on their sums. A shard reseeds the random source, so that
  // no two shards draw the same trials.
  int shards = 0;
  int shard = -1;
  string shard_dir = ".";

  function automatic bit combining();
    return shards > 0 && shard < 0;
  endfunction

  function automatic int shard_trials(int total);
    if (shards == 0) return total;
    if (combining()) return 0;
    return (shard + 1) * total / shards - shard * total / shards;
  endfunction

  // Writes or adds up the tallies; returns 1 where this run judges the target
  function automatic bit shard_exchange(int total, inout int detected, inout int located,
                                        inout int regrouped, inout int wrong,
                                        inout real freq_error_square);
    int handle;
    int fields;
    int index;
    int count;
    int trials_read;
    int values[5];
    real square;
    string path;
    if (shards == 0) return 1;
    if (!combining()) begin
      path   = $sformatf("%s/shard_%0d.txt", shard_dir, shard);
      handle = $fopen(path, "w");
      if (handle == 0) begin
        sanity_fail($sformatf("cannot write %s", path));
        return 0;
      end
      $fdisplay(handle, "shard %0d of %0d: %0d %0d %0d %0d %0d %0.12f", shard, shards,
                shard_trials(total), detected, located, regrouped, wrong, freq_error_square);
      $fclose(handle);
      $display("shard %0d of %0d: %0d trials written to %s", shard, shards, shard_trials(total),
               path);
      return 0;
    end
    trials_read = 0;
    for (int part = 0; part < shards; part++) begin
      path   = $sformatf("%s/shard_%0d.txt", shard_dir, part);
      handle = $fopen(path, "r");
      sanity_checks++;
      if (handle == 0) begin
        sanity_fail($sformatf("shard %0d of %0d has no result (%s)", part, shards, path));
        continue;
      end
      fields = $fscanf(
          handle,
          "shard %d of %d: %d %d %d %d %d %f",
          index,
          count,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          square
      );
      $fclose(handle);
      if (fields != 8 || index != part || count != shards) begin
        sanity_fail($sformatf("shard %0d of %0d: unreadable result in %s", part, shards, path));
        continue;
      end
      trials_read += values[0];
      detected += values[1];
      located += values[2];
      regrouped += values[3];
      wrong += values[4];
      freq_error_square += square;
    end
    sanity_checks++;
    if (trials_read != total)
      sanity_fail($sformatf("the shards ran %0d trials of %0d", trials_read, total));
    $display("%0d shards combined: %0d trials", shards, trials_read);
    return 1;
  endfunction

  string test_name;
  int trials;
  real esn0_db;
  int alpha_measure;

  initial begin
    tb.rst_n = 1'b0;
    ring.job_valid = 1'b0;
    ring.job_desc = '0;
    cfg.cfg = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "seg_l8";
    if (!$value$plusargs("trials=%d", trials)) trials = 10;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = -10.0;
    if (!$value$plusargs("alpha=%d", alpha_measure)) alpha_measure = 3700;
    void'($value$plusargs("shards=%d", shards));
    void'($value$plusargs("shard=%d", shard));
    void'($value$plusargs("shard_dir=%s", shard_dir));
    rng = new(64'h5EED_0000 + $urandom);
    if (shards > 0 && shard >= 0) rng.reseed(rng.next() + 64'(shard + 1) * 64'hD1B5_4A32_D192_ED03);
    gen = new(rng);
    model = new(MaxFft);
    ring_model = new(ring, tb, rng);
    scoreboard = new(ring, tb, evt, rng);
    grouping = new();
    pm_check = new(model, gen);
    fork
      ring_model.run();
      scoreboard.run();
    join_none
    repeat (4) @(posedge tb.clk);
    tb.rst_n <= 1'b1;
    @(posedge tb.clk);

    case (test_name)
      // Segment sums at L = 8, 16 and 64, seen through bit-exact results
      "seg_l8": begin
        run_job(256, 8, 6, 32, 31, 2000, 1, 37.0, 3.3, 0.0, 1, 0);
        run_job(256, 8, 6, 32, 32, 2000, 1, 12.5, -7.8, 0.0, 0, 0);
        run_job(300, 8, 6, 64, 20, 2000, 1, 100.0, 1.0, 3.0, 0, -200);
      end
      "seg_l16": begin
        ring_model.gap_percent = 30;
        scoreboard.res_ready_percent = 50;
        run_job(512, 16, 6, 64, 31, 2000, 1, 81.0, -2.25, 0.0, 1, 0);
        run_job(512, 16, 7, 64, 40, 2000, 1, 3.0, 10.6, -3.0, 0, 0);
      end
      "seg_l64": begin
        run_job(1024, 64, 6, 32, 31, 2000, 1, 20.0, 0.4, 0.0, 1, 0);
        run_job(1000, 64, 6, 32, 31, 2000, 1, 50.5, -0.45, 0.0, 0, 0);
      end

      // Offset on a bin edge, at the search limit and beyond it
      "bin_edge": begin
        run_job(1024, 16, 7, 32, 20, 2000, 1, 10.0, 5.5, 0.0, 0, 0);
        run_job(1024, 16, 7, 32, 20, 2000, 1, 10.0, 20.0, 0.0, 0, 0);
        run_job(1024, 16, 7, 32, 20, 2000, 1, 10.0, -20.0, 0.0, 0, 0);
        run_job(1024, 16, 7, 32, 20, 2000, 1, 10.0, 20.5, 0.0, 0, 0, 1, 0);
        run_job(1024, 16, 7, 32, 63, 2000, 1, 10.0, -63.5, 0.0, 0, 0, 1, 0);
      end

      // Preamble at the first and at the last hypothesis
      "hyp_edges": begin
        run_job(512, 16, 6, 64, 31, 2000, 1, 0.0, 1.2, 0.0, 0, 0);
        run_job(512, 16, 6, 64, 31, 2000, 1, 127.0, -1.2, 0.0, 0, 0);
      end

      // Largest sizes: N = 1,024 with P = 8,192
      "n1024_p8192": begin
        watchdog_limit = 600_000;
        run_job(8192, 8, 10, 32, 200, 3000, 1, 29.0, 40.3, -12.0, 0, 0);
        check_time();
      end

      // N = 512, the one FFT size no other test uses
      "n512": begin
        run_job(2048, 16, 9, 32, 100, 2000, 1, 45.0, -30.4, 0.0, 0, 0);
        run_job(2048, 32, 9, 64, 200, 2000, 1, 90.0, 62.5, -3.0, 0, 0);
      end

      "noise_only": begin
        run_job(1024, 16, 7, 64, 63, 3700, 0, 0.0, 0.0, 0.0, 0, 0);
        run_job(256, 8, 6, 32, 31, 3700, 0, 0.0, 0.0, 0.0, 0, 0);
      end

      // Every ring wait of the formula: writer pace, read gaps and request backpressure
      "acq_time": begin
        ring_model.writer_pace = 1;
        run_job(1024, 16, 7, 64, 63, 3700, 1, 40.0, 3.0, -5.0, 0, 0);
        check_time();
        ring_model.writer_pace = 0;
        run_job(1024, 16, 7, 64, 63, 3700, 1, 90.0, -3.0, -5.0, 0, 0);
        check_time();
        ring_model.gap_percent = 20;
        run_job(256, 8, 6, 96, 31, 3700, 1, 150.0, 2.0, 0.0, 0, 0);
        check_time();
        ring_model.req_ready_percent = 30;
        scoreboard.res_ready_percent = 25;
        run_job(1024, 70, 6, 20, 63, 3700, 1, 20.0, 1.5, 0.0, 0, 0, 1, 0);
        check_time();
        ring_model.gap_percent = 5;
        run_job(256, 8, 6, 2047, 31, 3700, 1, 1500.0, -2.0, 0.0, 0, 0);
        check_time();
        for (int job = 0; job < 3; job++) begin
          run_job(256, 8, 6, 256, 31, 3700, 0, 0.0, 0.0, 0.0, 0, 0);
          check_time();
        end
      end

      // Skipped jobs among normal ones, back to back and under result backpressure
      "skip": begin
        run_job(512, 16, 6, 32, 31, 2000, 1, 20.0, 1.0, 0.0, 1, 0);
        check_time();
        run_skip_job();
        run_skip_job();
        run_job(256, 8, 6, 64, 31, 2000, 0, 0.0, 0.0, 0.0, 0, 0);
        check_time();
        run_skip_job();
        scoreboard.res_ready_percent = 30;
        ring_model.gap_percent = 20;
        for (int job = 0; job < 6; job++) run_skip_job();
        run_job(512, 16, 7, 64, 40, 2000, 1, 70.0, -3.5, 0.0, 0, 0);
        check_time();
        run_skip_job();
        scoreboard.res_ready_percent = 100;
        run_job(256, 8, 6, 32, 31, 2000, 1, 33.0, 2.5, 0.0, 1, 0);
        check_time();
        run_skip_job();
      end

      // Reset at every step of a job, then a job in the first clock after it
      "reset": begin
        int results_before;
        longint due;

        // Set-up
        results_before = scoreboard.results;
        run_job(512, 16, 6, 64, 31, 2000, 1, 20.0, 1.0, 0.0, 1, 0, 0);
        repeat (3) @(posedge tb.clk);
        reset_unit(2);
        job_after_reset("set-up", results_before);

        // Stream of the first pass
        results_before = scoreboard.results;
        run_job(512, 16, 6, 64, 31, 2000, 1, 20.0, 1.0, 0.0, 0, 0, 0);
        repeat (700) @(posedge tb.clk);
        reset_unit(3);
        job_after_reset("the stream", results_before);

        // FFT
        results_before = scoreboard.results;
        run_job(256, 8, 6, 32, 31, 2000, 1, 5.0, 2.0, 0.0, 0, 0, 0);
        repeat (1200) @(posedge tb.clk);
        reset_unit(1);
        job_after_reset("the FFT", results_before);

        // Final arithmetic, 40 clocks before the result is due
        results_before = scoreboard.results;
        run_job(256, 8, 6, 32, 31, 2000, 1, 45.0, -1.0, 0.0, 1, 0, 0);
        due = last_job_cycle + model.acq_time(scoreboard.ring_wait);
        while (tb.cycle < due - 40) begin
          @(posedge tb.clk);
          due = last_job_cycle + model.acq_time(scoreboard.ring_wait);
        end
        reset_unit(2);
        job_after_reset("the final arithmetic", results_before);

        // Detected result waiting for res_ready
        results_before = scoreboard.results;
        scoreboard.res_ready_percent = 0;
        run_job(256, 8, 6, 32, 31, 2000, 1, 12.0, 3.0, 0.0, 1, 0, 0);
        sanity_checks++;
        if (!scoreboard.expected[0].acq.detect)
          sanity_fail(
              "the job held at res_ready is not a detection, so evt.detected is not tested");
        while (!ring.res_valid) @(posedge tb.clk);
        repeat (5) @(posedge tb.clk);
        reset_unit(2);
        scoreboard.res_ready_percent = 100;
        job_after_reset("a result waiting for res_ready", results_before);

        // Skipped job's result waiting for res_ready
        results_before = scoreboard.results;
        scoreboard.res_ready_percent = 0;
        run_skip_job(0);
        repeat (4) @(posedge tb.clk);
        reset_unit(1);
        scoreboard.res_ready_percent = 100;
        job_after_reset("a skipped job's result", results_before);
      end

      // PM job reset in the second pass, whose first pair holds the first pass's last
      // hypothesis, in the final arithmetic beside the chip timing, and with its result
      // waiting; each followed by a PM job in the first clock after the reset
      "pm_reset": begin
        int results_before;
        longint due;
        string points[3];
        real starts[3];
        real freqs[3];
        points = '{"the second pass", "the final arithmetic", "a PM result waiting for res_ready"};
        starts = '{63.5, 20.25, 40.75};
        freqs = '{3.0, -2.0, 1.0};
        pm_mode = 1;
        pm_cycles = 4;
        for (int step = 0; step < 3; step++) begin
          results_before = scoreboard.results;
          if (step == 2) scoreboard.res_ready_percent = 0;
          run_job(256, 16, 8, (step == 0) ? 64 : 32, 127, 2000, 1, starts[step], freqs[step], 0.0,
                  1, 0, 0);
          case (step)
            0: repeat (18 + 20_860 + 1_000) @(posedge tb.clk);
            1: begin
              due = last_job_cycle + model.acq_time(scoreboard.ring_wait);
              while (tb.cycle < due - 40) begin
                @(posedge tb.clk);
                due = last_job_cycle + model.acq_time(scoreboard.ring_wait);
              end
            end
            default: begin
              sanity_checks++;
              if (!scoreboard.expected[0].acq.detect)
                sanity_fail(
                    "the PM job held at res_ready is not a detection, so evt.detected is not tested");
              while (!ring.res_valid) @(posedge tb.clk);
              repeat (5) @(posedge tb.clk);
            end
          endcase
          reset_unit((step == 1) ? 1 : 2);
          scoreboard.res_ready_percent = 100;
          job_after_reset(points[step], results_before);
        end
      end

      // Random settings, ring gaps, result backpressure and short stored windows
      "random": begin
        ring_model.gap_percent = 25;
        scoreboard.res_ready_percent = 40;
        for (int job = 0; job < 6; job++) begin
          int p_len;
          int s_len;
          int f_log2;
          int w_sym;
          s_len  = rng.range(6, 70);
          f_log2 = rng.range(6, 8);
          p_len  = rng.range(256, 1024);
          while ((p_len + ((s_len < 8) ? 8 : (s_len > 64) ? 64 : s_len) - 1) /
                 ((s_len < 8) ? 8 : (s_len > 64) ? 64 : s_len) > (1 << f_log2))
          p_len = p_len - 64;
          w_sym = rng.range(1, 3) * 32 + rng.range(0, 31);
          run_job(p_len, s_len, f_log2, w_sym, rng.range(0, 1023), rng.range(0, 8000), rng.bit1(),
                  rng.range(0, 64 * (w_sym >> 5) - 1), rng.uniform_range(-20.0, 20.0),
                  rng.uniform_range(-10.0, 5.0), 0, rng.range(0, 1) ? -int'(rng.range(0, 600)) : 0,
                  1, 0);
        end
      end

      // Detection and false-alarm measurement (+trials, +esn0, +alpha)
      "detect_measure": begin
        int false_alarms;
        int detected_trials;
        ring_model.writer_pace = 0;
        for (int trial = 0; trial < trials; trial++)
        run_job(1024, 16, 7, 64, 63, alpha_measure, 1, rng.uniform_range(0.0, 127.0),
                rng.uniform_range(-63.0, 63.0), esn0_db, 0, 0, 1, 0);
        detected_trials = detections;
        $display("detection: %0d of %0d at Es/N0 %0.1f dB, rms frequency error %0.3f bins",
                 detections, trials, esn0_db, (freq_error_count > 0) ? $sqrt
                 (freq_error_sum / freq_error_count) : 0.0);
        detections = 0;
        for (int trial = 0; trial < trials; trial++)
        run_job(1024, 16, 7, 64, 63, alpha_measure, 0, 0.0, 0.0, 0.0, 0, 0);
        false_alarms = detections;
        $display("false alarms: %0d of %0d", false_alarms, trials);
        if (trials >= 200) begin
          sanity_checks += 3;
          if (detected_trials * 100 < 95 * trials) sanity_fail("detection below 95%");
          if (freq_error_count == 0 || freq_error_sum / freq_error_count > 0.0625)
            sanity_fail("rms frequency error not under a quarter bin");
          if (false_alarms * 100 > trials) sanity_fail("false alarms above 1%");
        end else $display("fewer than 200 trials: the targets are not evaluated");
      end

      // Requirement's detection and frequency-error target, judged on the unit's results
      "detect_target": begin
        int  detected;
        int  located;
        int  regrouped;
        int  wrong;
        real freq_error_square;
        real rms;
        if (!$value$plusargs("trials=%d", trials)) trials = 200;
        {detected, located, regrouped, wrong} = '0;
        freq_error_square = 0.0;
        if (!combining()) run_target(1, shard_trials(trials), detected, located, freq_error_square);
        if (shard_exchange(trials, detected, located, regrouped, wrong, freq_error_square)) begin
          rms = (located > 0) ? $sqrt(freq_error_square / located) : 0.0;
          $display(
              "detect target: %0d of %0d detected within one sample (%0.1f%%), %0d with detect set, rms frequency error %0.3f bin, alpha %0d/256",
              located, trials, 100.0 * located / trials, detected, rms, target_alpha());
          sanity_checks += 3;
          if (trials < 200) sanity_fail($sformatf("%0d trials, the target needs 200", trials));
          if (located * 100 < 95 * trials)
            sanity_fail($sformatf("detection %0d of %0d, below 95%%", located, trials));
          if (located == 0 || rms >= 0.25)
            sanity_fail($sformatf("rms frequency error %0.3f bin, not under 0.25", rms));
        end
      end

      // Requirement's false-alarm target on noise-only windows at the same noise level
      "false_alarm_target": begin
        int  detected;
        int  located;
        int  regrouped;
        int  wrong;
        real freq_error_square;
        if (!$value$plusargs("trials=%d", trials)) trials = 200;
        {detected, located, regrouped, wrong} = '0;
        freq_error_square = 0.0;
        if (!combining()) run_target(0, shard_trials(trials), detected, located, freq_error_square);
        if (shard_exchange(trials, detected, located, regrouped, wrong, freq_error_square)) begin
          $display(
              "false-alarm target: %0d of %0d noise-only windows detected (%0.1f%%), alpha %0d/256",
              detected, trials, 100.0 * detected / trials, target_alpha());
          sanity_checks += 2;
          if (trials < 200) sanity_fail($sformatf("%0d trials, the target needs 200", trials));
          if (detected * 100 > trials)
            sanity_fail($sformatf("false alarms %0d of %0d, above 1%%", detected, trials));
        end
      end

      // PM chip offset in sixteenths of a chip (+sc_cycles)
      "pm_sweep": begin
        int cycles;
        if (!$value$plusargs("sc_cycles=%d", cycles)) cycles = 4;
        run_pm_sweep(cycles);
      end

      "pm_pass_boundary": run_pm_boundary();

      "pm_noise_only": begin
        pm_mode = 1;
        for (int job = 0; job < 2; job++) begin
          pm_cycles = (job == 0) ? 4 : 16;
          run_job(256, (job == 0) ? 16 : 64, 8, (job == 0) ? 64 : 32, 127, 2700, 0, 0.0, 0.0, 0.0,
                  0, 0);
        end
      end

      // PM acquisition time: writer pace, gaps and backpressure, the clamps of Nsc and Pc,
      // and PSK and PM jobs in turn
      "pm_time": begin
        bit modes[8];
        int cycles[8];
        int preambles[8];
        int segments[8];
        int fft_sizes[8];
        int windows[8];
        int limits[8];
        real starts[8];
        real freqs[8];
        modes = '{1, 1, 1, 1, 1, 0, 1, 0};
        cycles = '{4, 4, 0, 31, 17, 17, 2, 2};
        preambles = '{256, 256, 512, 300, 256, 512, 256, 256};
        segments = '{16, 16, 8, 64, 64, 16, 16, 8};
        fft_sizes = '{8, 8, 7, 8, 8, 6, 7, 6};
        windows = '{64, 64, 32, 32, 32, 64, 32, 32};
        limits = '{127, 127, 63, 127, 127, 31, 63, 31};
        starts = '{40.0, 90.0, 20.5, 10.0, 33.25, 20.0, 12.75, 5.0};
        freqs = '{3.0, -3.0, 1.5, -2.0, 2.0, 1.0, 4.0, -1.0};
        for (int job = 0; job < 8; job++) begin
          ring_model.writer_pace = (job == 0);
          ring_model.gap_percent = (job >= 1 && job <= 4) ? 20 : 0;
          ring_model.req_ready_percent = (job >= 1 && job <= 4) ? 30 : 100;
          scoreboard.res_ready_percent = (job >= 1 && job <= 4) ? 25 : 100;
          pm_mode = modes[job];
          pm_cycles = cycles[job];
          run_job(preambles[job], segments[job], fft_sizes[job], windows[job], limits[job],
                  modes[job] ? 2700 : 2000, 1, starts[job], freqs[job], (job == 0) ? -3.0 : 0.0, 0,
                  0, 1, job != 3);
          check_time();
        end
      end

      // PM jobs with random settings, ring gaps and result backpressure
      "pm_random": begin
        pm_mode = 1;
        ring_model.gap_percent = 25;
        scoreboard.res_ready_percent = 40;
        for (int job = 0; job < 6; job++) begin
          int p_len;
          int s_len;
          int f_log2;
          int w_sym;
          int chips;
          pm_cycles = (job == 5) ? rng.range(17, 31) : rng.range(1, 16);
          s_len = 2 * rng.range(4, 32) + ((job == 4) ? 1 : 0);
          f_log2 = rng.range(6, 9);
          p_len = rng.range(256, 1024);
          while (2 * longint'(clamped_cycles()) * p_len > PM_CHIPS_MAX) p_len = p_len - 32;
          if (p_len < 64) p_len = 64;
          chips = pattern_len(p_len);
          while ((chips + s_len - 1) / s_len > (1 << f_log2)) f_log2++;
          if (f_log2 > 10) f_log2 = 10;
          while ((chips + s_len - 1) / s_len > (1 << f_log2)) s_len = s_len + 2;
          w_sym = rng.range(1, 2) * 32 + rng.range(0, 31);
          run_job(p_len, s_len, f_log2, w_sym, rng.range(0, 1023), rng.range(0, 8000), rng.bit1(),
                  rng.range(0, 64 * (w_sym >> 5) - 1), rng.uniform_range(-20.0, 20.0),
                  rng.uniform_range(-10.0, 5.0), 0, rng.range(0, 1) ? -int'(rng.range(0, 600)) : 0,
                  1, 0);
        end
      end

      // Feature's PM detection and frequency-error check, judged on the unit's results
      "pm_detect_target": begin
        int  detected;
        int  located;
        int  regrouped;
        int  wrong;
        real freq_error_square;
        real rms;
        if (!$value$plusargs("trials=%d", trials)) trials = 200;
        {detected, located, regrouped, wrong} = '0;
        freq_error_square = 0.0;
        if (!combining())
          run_pm_target(1, shard_trials(trials), detected, located, regrouped, freq_error_square);
        wrong = grouping.wrong;
        if (shard_exchange(trials, detected, located, regrouped, wrong, freq_error_square)) begin
          rms = (located > 0) ? $sqrt(freq_error_square / located) : 0.0;
          $display(
              "PM detect target: %0d of %0d detected with the right chip grouping (%0.1f%%), %0d with detect set, %0d a chip or more off, %0d left wrong by the grouping search, rms frequency error %0.3f bin, alpha %0d/256",
              located, trials, 100.0 * located / trials, detected, regrouped, wrong, rms,
              pm_target_alpha());
          sanity_checks += 3;
          if (trials < 200) sanity_fail($sformatf("%0d trials, the check needs 200", trials));
          if (located * 100 < 95 * trials)
            sanity_fail($sformatf("PM detection %0d of %0d, below 95%%", located, trials));
          if (located == 0 || rms >= 0.25)
            sanity_fail($sformatf("PM rms frequency error %0.3f bin, not under 0.25", rms));
        end
      end

      // Feature's PM false-alarm check on noise-only windows at the same noise level
      "pm_false_alarm_target": begin
        int  detected;
        int  located;
        int  regrouped;
        int  wrong;
        real freq_error_square;
        if (!$value$plusargs("trials=%d", trials)) trials = 200;
        {detected, located, regrouped, wrong} = '0;
        freq_error_square = 0.0;
        if (!combining())
          run_pm_target(0, shard_trials(trials), detected, located, regrouped, freq_error_square);
        if (shard_exchange(trials, detected, located, regrouped, wrong, freq_error_square)) begin
          $display(
              "PM false-alarm target: %0d of %0d noise-only windows detected (%0.1f%%), alpha %0d/256",
              detected, trials, 100.0 * detected / trials, pm_target_alpha());
          sanity_checks += 2;
          if (trials < 200) sanity_fail($sformatf("%0d trials, the check needs 200", trials));
          if (detected * 100 > trials)
            sanity_fail($sformatf("PM false alarms %0d of %0d, above 1%%", detected, trials));
        end
      end

      // PM detection and false alarms against the CFAR window. Every window of at least 8 Nsc
      // chips must detect 95% of bursts and raise at most 1% false alarms.
      "pm_window": begin
        int cycles;
        int rtl_trials;
        int alpha;
        real esf_db;
        int detected[4];
        int false_alarms[4];
        if (!$value$plusargs("sc_cycles=%d", cycles)) cycles = 16;
        if (!$value$plusargs("trials=%d", trials)) trials = 100;
        if (!$value$plusargs("rtl_trials=%d", rtl_trials)) rtl_trials = 2;
        if (!$value$plusargs("alpha=%d", alpha)) alpha = 4096;
        if (!$value$plusargs("esf=%f", esf_db)) esf_db = 6.0;
        run_pm_window(cycles, trials, rtl_trials, esf_db, alpha, detected, false_alarms);
        foreach (pm_windows[w]) begin
          if (pm_windows[w] < 8 * cycles) continue;
          sanity_checks += 2;
          if (detected[w] * 100 < 95 * trials)
            sanity_fail($sformatf(
                        "PM window %0d chips at Nsc %0d: detection %0d of %0d, below 95%%",
                        pm_windows[w],
                        cycles,
                        detected[w],
                        trials
                        ));
          if (false_alarms[w] * 100 > trials)
            sanity_fail($sformatf(
                        "PM window %0d chips at Nsc %0d: false alarms %0d of %0d, above 1%%",
                        pm_windows[w],
                        cycles,
                        false_alarms[w],
                        trials
                        ));
        end
      end

      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (10) @(posedge tb.clk);
    if (scoreboard.expected.size() != 0)
      scoreboard.fail($sformatf("%0d results missing", scoreboard.expected.size()));
    if (ring_model.errors + scoreboard.errors + sanity_errors + pm_check.errors == 0 &&
        (scoreboard.results > 0 || combining()))
      $display(
          "TEST PASSED checks=%0d",
          ring_model.checks + scoreboard.checks + sanity_checks + pm_check.checks
      );
    else $display("TEST FAILED");
    $finish;
  end

endmodule
