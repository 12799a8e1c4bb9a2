// Tracking loop harness in residual-carrier PM mode: timing and carrier units
// in series on PCM/PSK/PM bursts, measuring the residual-carrier loop's phase
// error, cycle and chip slips, and the payload SNR of the carrier unit's output.
module tb_loop_pm;
  import bdg_pkg::*;
  import loop_pm_gen_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  task automatic drive_tick();
    @(posedge clk);
    #1;
  endtask

  bdg_link_if #(.DATA_W($bits(bdg_sample_t))) replay ();
  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) tim_to_pll ();
  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) pll_out ();
  bdg_hdr_if hdr ();
  bdg_cfg_if cfg ();

  bdg_tim u_tim (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_link (replay),
      .out_link(tim_to_pll),
      .cfg     (cfg)
  );

  bdg_pll u_pll (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_link (tim_to_pll),
      .out_link(pll_out),
      .hdr     (hdr),
      .cfg     (cfg)
  );

  localparam int LOOP_DELAY = 8;
  localparam int SNR_BLOCK = 1024;

  pm_burst_gen gen;
  int errors = 0;
  int checks = 0;
  bdg_cfg_t cfg_value;
  bdg_desc_t desc;

  // Settings
  int symbols;
  int settle;
  int max_clocks;
  real esn0_db;
  real bn;
  real limit_ratio;
  real snr_limit_db;
  int arm_shift;
  bit check_jitter;
  bit check_slips;
  bit check_snr;

  // Sink and header responder
  int ends = 0;
  always begin
    drive_tick();
    pll_out.ready = 1'b1;
    pll_out.desc_ready = 1'b1;
  end

  always begin
    drive_tick();
    hdr.valid = 1'b0;
    if (rst_n && hdr.ready) begin
      hdr.valid = 1'b1;
      hdr.burst_id = '0;
      hdr.abort_burst = 1'b0;
      hdr.qpsk = 1'b0;
      hdr.codewords = CW_INDEX_W'(gen.codewords);
      hdr.payload_symbols = 16'(gen.payload_symbols);
      drive_tick();
      hdr.valid = 1'b0;
    end
  end

  always begin
    @(posedge clk);
    #2;
    if (pll_out.desc_valid && pll_out.desc_ready && pll_out.desc.kind == DESC_END) begin
      ends++;
      desc = pll_out.desc;
    end
  end

  // Chips into the carrier unit against the generator's chips and carrier
  real chip_carrier = 0.0;
  real chip_arm = 0.0;
  real chip_power = 0.0;
  int  chip_count = 0;
  int  chips_in = 0;
  always @(posedge clk) begin
    if (rst_n && tim_to_pll.valid && tim_to_pll.ready) begin
      bdg_symbol_t y;
      real ph, re, im;
      y = tim_to_pll.data;
      if (chips_in >= settle * gen.chips_per_symbol && chips_in < gen.total_chips) begin
        ph = -2.0 * PI * gen.carrier(real'(chips_in));
        re = real'(y.i) * $cos(ph) - real'(y.q) * $sin(ph);
        im = real'(y.i) * $sin(ph) + real'(y.q) * $cos(ph);
        chip_carrier += re;
        chip_arm += im * gen.chip_value(chips_in);
        chip_power += re * re + im * im;
        chip_count++;
      end
      chips_in++;
    end
  end

  // NCO phase error at every chip the derotator takes, in cycles
  // The residual-carrier detector has no phase ambiguity, so the error is
  // folded to one turn and a jump of a third of a turn is a cycle slip.
  real sum_sq = 0.0;
  real sum_error = 0.0;
  int  measured = 0;
  int  slips_seen = 0;
  real last_error = 0.0;
  int  chips_taken = 0;
  always @(posedge clk) begin
    if (rst_n && u_pll.taken_valid) begin
      real nco;
      real err;
      nco = real'(u_pll.theta[47:16]) / (2.0 ** 32);
      err = gen.carrier(real'(chips_taken)) - nco;
      err = err - $floor(err + 0.5);
      if (chips_taken >= settle * gen.chips_per_symbol) begin
        sum_sq += err * err;
        sum_error += err;
        measured++;
        if ((err - last_error) > 1.0 / 3.0 || (last_error - err) > 1.0 / 3.0) slips_seen++;
      end
      last_error = err;
      chips_taken++;
    end
  end

  // Output symbols: one per symbol, the data arm turned by -90 degrees
  // Payload SNR by the demapper's M2M4 estimator over the payload symbols, and
  // data-aided against the known bits. The data-aided mean over every block
  // of 1,024 symbols must stay positive, since a chip slip that is not
  // regrouped flips or cancels the data arm.
  int  symbols_out = 0;
  real payload_m2 = 0.0;
  real payload_m4 = 0.0;
  real payload_mean = 0.0;
  real payload_mean_sq = 0.0;
  real payload_quad_sq = 0.0;
  int  payload_count = 0;
  real block_sum = 0.0;
  int  block_count = 0;
  int  blocks = 0;
  int  blocks_low = 0;
  always @(posedge clk) begin
    if (rst_n && pll_out.valid && pll_out.ready) begin
      bdg_symbol_t z;
      real re, im, power, bit_value;
      int pos;
      z = pll_out.data;
      bit_value = (symbols_out < gen.total_symbols) ? gen.sym[symbols_out] : 0.0;
      re = real'(z.i) * bit_value;
      im = real'(z.q) * bit_value;
      pos = symbols_out - gen.preamble_len - 128;
      if (symbols_out >= settle && symbols_out < gen.total_symbols) begin
        block_sum += re;
        block_count++;
        if (block_count == SNR_BLOCK) begin
          blocks++;
          if (block_sum <= 0.0) blocks_low++;
          block_sum   = 0.0;
          block_count = 0;
        end
      end
      if (symbols_out >= settle && pos >= 0 && pos % (64 + gen.payload_symbols) >= 64
          && symbols_out < gen.total_symbols) begin
        power = real'(z.i) * real'(z.i) + real'(z.q) * real'(z.q);
        payload_m2 += power;
        payload_m4 += power * power;
        payload_mean += re;
        payload_mean_sq += re * re;
        payload_quad_sq += im * im;
        payload_count++;
      end
      symbols_out++;
    end
  end

  function automatic bdg_gain_t gain_of(real value);
    bdg_gain_t g;
    int shift = 0;
    if (value > 65535.0) $fatal(1, "gain %f does not fit the gain format", value);
    while (value * (2.0 ** (shift + 1)) < 65535.0 && shift < 62) shift++;
    g.mant  = 16'($rtoi(value * (2.0 ** shift)));
    g.shift = 6'(shift);
    return g;
  endfunction

  function automatic real gain_value(bdg_gain_t g);
    return real'(g.mant) * (2.0 ** -real'(g.shift));
  endfunction

  // Shift s that scales the carrier and data arms of 2N chips to the rails
  function automatic int shift_of(int n);
    if (n <= 1) return 1;
    if (n <= 2) return 2;
    if (n <= 4) return 3;
    if (n <= 8) return 4;
    return 5;
  endfunction

  // Noise bandwidth of the carrier loop per symbol
  // The loop equations are run on an impulse at the detector with the loop
  // delay and the loaded gains. The residual-carrier detector's gain per
  // radian is |a|, 2N chips of carrier amplitude amp over 2^s. F steps the
  // NCO 2N times per symbol, so k2 and k3 act 2N times as strongly.
  function automatic real noise_bandwidth(bdg_gain_t k1, bdg_gain_t k2, bdg_gain_t k3, real amp);
    real kd_cycle, g1, g2, g3, theta, freq, rate, delayed, sum;
    real error[LOOP_DELAY];
    kd_cycle = 2.0 * PI * real'(gen.chips_per_symbol) * amp / (2.0 ** arm_shift);
    g1 = gain_value(k1) * kd_cycle / (2.0 ** 32);
    g2 = gain_value(k2) * kd_cycle * real'(gen.chips_per_symbol) / (2.0 ** 32);
    g3 = gain_value(k3) * kd_cycle * real'(gen.chips_per_symbol) / (2.0 ** 32);
    foreach (error[j]) error[j] = 0.0;
    theta = 0.0;
    freq  = 0.0;
    rate  = 0.0;
    sum   = 0.0;
    for (int k = 0; k < 60000; k++) begin
      if (k > 0) begin
        delayed = error[k%LOOP_DELAY];
        theta = theta + freq + g1 * delayed;
        freq = freq + rate + g2 * delayed;
        rate = rate + g3 * delayed;
      end
      error[k%LOOP_DELAY] = (k == 0 ? 1.0 : 0.0) - theta;
      sum += theta * theta;
    end
    return sum / 2.0;
  endfunction

  // Cycle watchdog
  initial begin
    forever begin
      repeat (100000) @(posedge clk);
      if (max_clocks > 0 && $time / 10 > max_clocks) begin
        $error("no END after %0d clocks", max_clocks);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  initial begin
    int n_samples, s_i, s_q;
    real wn, scale, a_rail, a_carrier, a_arm, kd_tim, predicted, rms, mean, es_n0;
    real tim_kp, tim_ki, bn_loaded, bn_seen, carrier_seen, esn0_seen;
    real m2, m4, signal, snr_m2m4_db, snr_aided_db, aided_mean, aided_noise;
    real pre_bn;
    bdg_sample_t sample;

    if (!$value$plusargs("SYMBOLS=%d", symbols)) symbols = 20000;
    if (!$value$plusargs("ESN0=%f", esn0_db)) esn0_db = 0.0;
    if (!$value$plusargs("BN=%f", bn)) bn = 0.001;
    if (!$value$plusargs("LIMIT=%f", limit_ratio)) limit_ratio = 0.2;
    if (!$value$plusargs("SNR_LIMIT=%f", snr_limit_db)) snr_limit_db = 0.5;
    if (!$value$plusargs("SETTLE=%d", settle)) settle = 4000;
    check_jitter = $test$plusargs("CHECK_JITTER");
    check_slips = $test$plusargs("CHECK_SLIPS");
    check_snr = $test$plusargs("CHECK_SNR");

    cfg_value = '0;
    cfg_value.pre_poly = 24'h00B400;
    cfg_value.pre_seed = 24'h00ACE1;
    cfg_value.unique_word = 64'h1ACF_FC1D_5A3C_96E1;
    cfg.cfg = cfg_value;

    gen = new();
    gen.esn0_db = esn0_db;
    if (!$value$plusargs("INDEX=%f", gen.mod_index)) gen.mod_index = 1.0;
    if (!$value$plusargs("SC_CYCLES=%d", gen.sc_cycles)) gen.sc_cycles = 8;
    if (!$value$plusargs("PPM=%f", gen.rate_ppm)) gen.rate_ppm = 50.0;
    if (!$value$plusargs("RATE=%f", gen.doppler_rate)) gen.doppler_rate = 0.0;
    if (!$value$plusargs("PREAMBLE=%d", gen.preamble_len)) gen.preamble_len = 256;
    gen.freq = 0.0021;
    gen.phase0 = 0.37;
    gen.pre_poly = cfg_value.pre_poly;
    gen.pre_seed = cfg_value.pre_seed;
    gen.unique_word = cfg_value.unique_word;
    gen.codewords = (symbols + 65534) / 65535;
    gen.payload_symbols = symbols / gen.codewords;
    gen.start_offset = 8.0 + 100.0 / 256.0;
    if (2 * gen.sc_cycles * gen.preamble_len > PM_CHIPS_MAX)
      $fatal(1, "a preamble of %0d chips is over the limit", 2 * gen.sc_cycles * gen.preamble_len);
    gen.start();
    arm_shift = shift_of(gen.sc_cycles);

    // Levels on the 16-bit rails, six times the samples: residual carrier,
    // and the data arm's fundamental at the chip centres
    a_rail = 6.0 * gen.amplitude;
    a_carrier = a_rail * $cos(gen.mod_index);
    a_arm = a_rail * $sin(gen.mod_index) * 4.0 / PI;

    // START descriptor in chip units, as acquisition reports a PM burst:
    // first preamble chip at sample 8 + 100/256, frequency in cycles per chip,
    // phase of the data arm, a quarter turn ahead of the carrier
    desc = '0;
    desc.kind = DESC_START;
    desc.prof.acq.preamble_len = 14'(gen.preamble_len);
    desc.prof.carrier.mode = CARRIER_PM;
    desc.prof.carrier.sc_cycles = SC_CYCLES_W'(gen.sc_cycles);
    desc.acq.index_frac = 8'd100;
    desc.acq.freq = 32'($rtoi((gen.freq + 0.0001) / real'(gen.chips_per_symbol) * (2.0 ** 32)));
    desc.acq.phase = 16'($rtoi((gen.phase0 + 0.25 + 0.02) * 65536.0) % 65536);

    // Timing loop per chip: the Gardner detector on the fundamental
    // A sinusoid of amplitude a at a quarter of the sample rate gives
    // e = a^2 sin(2 pi tau) / 2^12 for a timing error of tau chips, so the
    // gain is pi a^2 / 2^12 per sample.
    kd_tim = PI * a_arm * a_arm / 4096.0;
    if (!$value$plusargs("TIM_KP=%f", tim_kp)) tim_kp = 0.0002;
    if (!$value$plusargs("TIM_KI=%f", tim_ki)) tim_ki = 0.00000002;
    desc.prof.tim.kp = gain_of(tim_kp / kd_tim * (2.0 ** 32));
    desc.prof.tim.ki = gain_of(tim_ki / kd_tim * (2.0 ** 32));

    // Carrier loop per symbol, third order, corrected for the loop delay,
    // with k2 and k3 over 2N because F is in cycles per chip
    if (!$value$plusargs("PRE_BN=%f", pre_bn)) pre_bn = 0.005;
    scale = (2.0 ** 32) / (2.0 * PI * real'(gen.chips_per_symbol) * a_carrier / (2.0 ** arm_shift));
    wn = pre_bn / 0.7845;
    desc.prof.pll.pre_k1 = gain_of(2.4 * wn * scale);
    desc.prof.pll.pre_k2 = gain_of(1.1 * wn * wn * scale / real'(gen.chips_per_symbol));
    desc.prof.pll.pre_k3 = '0;
    wn = bn / 0.7845;
    for (int pass = 0; pass < 4; pass++) begin
      desc.prof.pll.trk_k1 = gain_of(2.4 * wn * scale);
      desc.prof.pll.trk_k2 = gain_of(1.1 * wn * wn * scale / real'(gen.chips_per_symbol));
      desc.prof.pll.trk_k3 = gain_of(wn * wn * wn * scale / real'(gen.chips_per_symbol));
      bn_loaded = noise_bandwidth(desc.prof.pll.trk_k1, desc.prof.pll.trk_k2, desc.prof.pll.trk_k3,
                                  a_carrier);
      wn = wn * bn / bn_loaded;
    end
    desc.prof.pll.dd_mode = 1'b0;
    desc.prof.pll.lock_threshold = 8'd64;
    if (!$value$plusargs("MAX_CLOCKS=%d", max_clocks))
      max_clocks = 4 * gen.samples_total() + 100000;

    replay.valid = 1'b0;
    replay.desc_valid = 1'b0;
    replay.data = '0;
    rst_n = 1'b0;
    repeat (5) drive_tick();
    rst_n = 1'b1;
    drive_tick();

    // START, samples, END
    replay.desc = desc;
    replay.desc_valid = 1'b1;
    #1;
    while (!replay.desc_ready) begin
      drive_tick();
      #1;
    end
    drive_tick();
    replay.desc_valid = 1'b0;
    n_samples = gen.samples_total();
    for (int n = 0; n < n_samples; n++) begin
      gen.next(s_i, s_q);
      sample.i = 12'(s_i);
      sample.q = 12'(s_q);
      replay.data = sample;
      replay.valid = 1'b1;
      #1;
      while (!replay.ready) begin
        drive_tick();
        #1;
      end
      drive_tick();
      replay.valid = 1'b0;
    end
    desc.kind = DESC_END;
    replay.desc = desc;
    replay.desc_valid = 1'b1;
    #1;
    while (!replay.desc_ready) begin
      drive_tick();
      #1;
    end
    drive_tick();
    replay.desc_valid = 1'b0;
    while (ends == 0) drive_tick();

    // Channel and carrier unit input
    carrier_seen = chip_carrier / (chip_count > 0 ? chip_count : 1);
    bn_seen = noise_bandwidth(desc.prof.pll.trk_k1, desc.prof.pll.trk_k2, desc.prof.pll.trk_k3,
                              carrier_seen);
    $display(
        "loop pm: N %0d, m %.2f rad, channel Es/N0 %.2f dB (Es_f/N0 %.2f dB), %0d of %0d rail values clipped",
        gen.sc_cycles, gen.mod_index, gen.channel_esn0_db(), gen.fundamental_esn0_db(),
        gen.clipped, 2 * gen.next_sample);
    $display(
        "loop pm: %0d chips into the carrier unit, carrier %.1f (%.4f of nominal), data arm %.1f (%.4f of the fundamental)",
        chip_count, carrier_seen, carrier_seen / a_carrier,
        chip_arm / (chip_count > 0 ? chip_count : 1),
        chip_arm / (chip_count > 0 ? chip_count : 1) / a_arm);
    $display("loop pm: tracking Bn %.6f with the nominal carrier, %.6f with the carrier seen",
             bn_loaded, bn_seen);

    // Residual-carrier loop against sqrt(Bn T / (cos^2(m) Es/N0))
    es_n0 = 10.0 ** (esn0_db / 10.0);
    predicted = $sqrt(bn_seen / ($cos(gen.mod_index) ** 2 * es_n0));
    rms = 2.0 * PI * $sqrt(sum_sq / (measured > 0 ? measured : 1));
    mean = 2.0 * PI * sum_error / (measured > 0 ? measured : 1);
    $display(
        "loop pm: %0d chips measured, RMS phase error %.4f rad (mean %.4f), prediction %.4f rad, ratio %.3f",
        measured, rms, mean, predicted, rms / predicted);
    $display(
        "loop pm: %0d symbols out, %0d blocks of %0d with a data-aided mean not above 0, slips seen %0d, counted %0d, locked %0d",
        symbols_out, blocks_low, SNR_BLOCK, slips_seen, desc.res.slips, desc.res.locked);

    // Payload SNR, M2M4 and data-aided
    m2 = payload_m2 / (payload_count > 0 ? payload_count : 1);
    m4 = payload_m4 / (payload_count > 0 ? payload_count : 1);
    signal = 2.0 * m2 * m2 - m4;
    signal = signal > 0.0 ? $sqrt(signal) : 0.0;
    snr_m2m4_db = (signal > 0.0 && m2 > signal) ? 10.0 * $log10(signal / (m2 - signal)) : -99.0;
    aided_mean = payload_mean / (payload_count > 0 ? payload_count : 1);
    aided_noise = (payload_mean_sq + payload_quad_sq) / (payload_count > 0 ? payload_count : 1)
        - aided_mean * aided_mean;
    snr_aided_db = (aided_mean > 0.0 && aided_noise > 0.0) ?
        10.0 * $log10(aided_mean * aided_mean / aided_noise) : -99.0;
    $display(
        "loop pm: payload SNR over %0d symbols: M2M4 %.2f dB, data-aided %.2f dB, Es_f/N0 %.2f dB, M2M4 loss %.2f dB",
        payload_count, snr_m2m4_db, snr_aided_db, gen.fundamental_esn0_db(),
        gen.fundamental_esn0_db() - snr_m2m4_db);

    checks++;
    if (gen.channel_esn0_db() > esn0_db + 0.1 || gen.channel_esn0_db() < esn0_db - 0.1) begin
      errors++;
      $error("channel Es/N0 %.2f dB is not the requested %.2f dB", gen.channel_esn0_db(), esn0_db);
    end
    checks++;
    if (gen.clipped * 10000 > 2 * gen.next_sample) begin
      errors++;
      $error("%0d of %0d rail values clipped", gen.clipped, 2 * gen.next_sample);
    end
    checks++;
    if (symbols_out < gen.total_symbols) begin
      errors++;
      $error("%0d symbols out of the carrier unit, %0d sent", symbols_out, gen.total_symbols);
    end
    checks++;
    if (measured < (symbols - settle) * gen.chips_per_symbol / 2) begin
      errors++;
      $error("too few chips measured: %0d", measured);
    end
    if (check_jitter) begin
      checks++;
      if (rms > predicted * (1.0 + limit_ratio) || rms < predicted * (1.0 - limit_ratio)) begin
        errors++;
        $error("RMS phase error %.4f rad outside %.0f%% of %.4f", rms, limit_ratio * 100.0,
               predicted);
      end
    end
    if (check_slips) begin
      checks++;
      if (slips_seen != 0 || desc.res.slips != 0 || blocks_low != 0 || blocks == 0) begin
        errors++;
        $error("slips: %0d cycle slips seen, %0d counted, %0d of %0d blocks lost the data arm",
               slips_seen, desc.res.slips, blocks_low, blocks);
      end
    end
    if (check_snr) begin
      checks++;
      if (payload_count < SNR_BLOCK || snr_m2m4_db < gen.fundamental_esn0_db() - snr_limit_db
          || snr_m2m4_db > gen.fundamental_esn0_db() + snr_limit_db) begin
        errors++;
        $error("payload SNR %.2f dB over %0d symbols is not within %.1f dB of Es_f/N0 %.2f dB",
               snr_m2m4_db, payload_count, snr_limit_db, gen.fundamental_esn0_db());
      end
    end
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
