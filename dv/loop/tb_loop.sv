// Tracking loop harness: timing and carrier units in series, measuring the
// RMS phase error of the carrier NCO and the cycle slips
module tb_loop;
  import bdg_pkg::*;
  import loop_gen_pkg::*;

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

  burst_gen gen;
  int errors = 0;
  int checks = 0;
  bdg_cfg_t cfg_value;
  bdg_desc_t desc;

  // Settings
  int symbols;
  int min_measured;
  string code_name;
  real esn0_db;
  real bn;
  real rate_ppm;
  real doppler_rate;
  real limit_ratio;
  int settle;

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
      hdr.qpsk = gen.qpsk;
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

  // Carrier loop input against the generator's symbols and carrier
  real input_in_phase = 0.0;
  real input_in_phase_sq = 0.0;
  real input_quadrature_sq = 0.0;
  real input_quadrature_lag = 0.0;
  real last_quadrature = 0.0;
  int  input_count = 0;
  int  input_index = 0;
  always @(posedge clk) begin
    if (rst_n && tim_to_pll.valid && tim_to_pll.ready) begin
      bdg_symbol_t y;
      real ph, re, im;
      y = tim_to_pll.data;
      if (input_index >= settle && input_index < gen.total_symbols) begin
        ph = -2.0 * PI * gen.carrier(real'(input_index));
        re = (real'(y.i) * $cos(ph) - real'(y.q) * $sin(ph)) * gen.sym_i[input_index];
        im = (real'(y.i) * $sin(ph) + real'(y.q) * $cos(ph)) * gen.sym_i[input_index];
        input_in_phase += re;
        input_in_phase_sq += re * re;
        input_quadrature_sq += im * im;
        if (input_count > 0) input_quadrature_lag += im * last_quadrature;
        last_quadrature = im;
        input_count++;
      end
      input_index++;
    end
  end

  // NCO phase error at every derotated symbol, in cycles modulo the ambiguity
  real sum_sq = 0.0;
  real sum_error = 0.0;
  int  measured = 0;
  int  slips_seen = 0;
  real last_error = 0.0;
  real ambiguity;
  int  symbol_index = 0;
  int  trace_every = 0;
  initial if (!$value$plusargs("TRACE=%d", trace_every)) trace_every = 0;
  // The derotator takes the phase one clock after the symbol is accepted
  always @(posedge clk) begin
    if (rst_n && u_pll.taken_valid) begin
      real nco;
      real err;
      nco = real'(u_pll.theta[47:16]) / (2.0 ** 32);
      err = gen.carrier(real'(symbol_index)) - nco;
      err = err - ambiguity * $floor(err / ambiguity + 0.5);
      if (symbol_index >= settle) begin
        sum_sq += err * err;
        sum_error += err;
        measured++;
        // A jump of more than a third of the ambiguity between symbols is a slip
        if ((err - last_error) > ambiguity / 3.0 || (last_error - err) > ambiguity / 3.0)
          slips_seen++;
      end
      last_error = err;
      if (trace_every > 0 && symbol_index % trace_every == 0)
        $display(
            "loop trace: symbol %0d phase error %.4f cycles, frequency %.6f, rate %g",
            symbol_index,
            err,
            real'(u_pll.freq) / (2.0 ** 48),
            real'(u_pll.rate) / (2.0 ** 48)
        );
      symbol_index++;
    end
  end

  // BPSK payload symbols of a shipped code: its unpunctured columns of Z = 64 m bits
  function automatic int shipped_payload_symbols(string name);
    int columns;
    for (int c = 0; c < bdg_codes_pkg::CODE_COUNT; c++) begin
      if (bdg_codes_pkg::CODE_NAME[c] != name) continue;
      columns = 0;
      for (int j = 0; j < bdg_codes_pkg::CODE_COLS[c]; j++)
      if (!bdg_codes_pkg::CODE_PUNCT_MASK[c][j]) columns++;
      return columns * 64 * bdg_codes_pkg::CODE_LIFT_M[c];
    end
    $fatal(1, "no shipped code %s", name);
    return 0;
  endfunction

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

  // Noise bandwidth of the carrier loop in tracking, per symbol
  // The loop equations of the carrier unit are run on an impulse at the
  // detector, with the loop delay, the loaded gains and a Costas BPSK detector
  // of gain amp^2 / 2^14 per radian. Bn is half the sum of the squared response.
  function automatic real noise_bandwidth(bdg_gain_t k1, bdg_gain_t k2, bdg_gain_t k3, real amp);
    real kd_cycle, g1, g2, g3, theta, freq, rate, delayed, sum;
    real error[LOOP_DELAY];
    kd_cycle = 2.0 * PI * amp * amp / 16384.0;
    g1 = gain_value(k1) * kd_cycle / (2.0 ** 32);
    g2 = gain_value(k2) * kd_cycle / (2.0 ** 32);
    g3 = gain_value(k3) * kd_cycle / (2.0 ** 32);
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

  initial begin
    int n_samples, s_i, s_q;
    real kd, wn, scale, a_rail, predicted, rms_deg, pred_deg, esn0;
    real tim_kp, tim_ki, bn_loaded, bn_seen, amp_seen, noise_seen, esn0_seen, mean_deg;
    bdg_sample_t sample;

    if (!$value$plusargs("SYMBOLS=%d", symbols)) symbols = 20000;
    if (!$value$plusargs("ESN0=%f", esn0_db)) esn0_db = 0.0;
    if (!$value$plusargs("BN=%f", bn)) bn = 0.001;
    if (!$value$plusargs("PPM=%f", rate_ppm)) rate_ppm = 50.0;
    if (!$value$plusargs("RATE=%f", doppler_rate)) doppler_rate = 0.0;
    if (!$value$plusargs("LIMIT=%f", limit_ratio)) limit_ratio = 0.2;
    if (!$value$plusargs("SETTLE=%d", settle)) settle = 4000;

    cfg_value = '0;
    cfg_value.pre_poly = 24'h00B400;
    cfg_value.pre_seed = 24'h00ACE1;
    cfg_value.unique_word = 64'h1ACF_FC1D_5A3C_96E1;
    cfg.cfg = cfg_value;

    gen = new();
    gen.esn0_db = esn0_db;
    gen.rate_ppm = rate_ppm;
    gen.doppler_rate = doppler_rate;
    gen.freq = 0.0021;
    gen.phase0 = 0.37;
    gen.preamble_len = 1024;
    gen.pre_poly = cfg_value.pre_poly;
    gen.pre_seed = cfg_value.pre_seed;
    gen.unique_word = cfg_value.unique_word;

    // Layout: a shipped code in BPSK with +CODEWORDS codewords, as a modcod entry gives it, or
    // else +SYMBOLS payload symbols in codewords of up to 65,535 symbols
    if ($value$plusargs("CODE=%s", code_name)) begin
      if (!$value$plusargs("CODEWORDS=%d", gen.codewords)) gen.codewords = 1;
      gen.payload_symbols = shipped_payload_symbols(code_name);
      symbols = gen.codewords * gen.payload_symbols;
    end else begin
      gen.codewords = (symbols + 65534) / 65535;
      gen.payload_symbols = symbols / gen.codewords;
    end
    if (gen.codewords >= (1 << CW_INDEX_W) || gen.payload_symbols >= (1 << 16))
      $fatal(
          1,
          "%0d codewords of %0d payload symbols do not fit the header result",
          gen.codewords,
          gen.payload_symbols
      );
    if (!$value$plusargs("MEASURE=%d", min_measured)) min_measured = symbols / 2;

    gen.start_offset = 8.0 + 100.0 / 256.0;
    gen.start();
    ambiguity = gen.qpsk ? 0.25 : 0.5;

    // Loop settings: timing loop as in the timing unit test, carrier loop
    // third order at bandwidth bn with a Costas BPSK detector after the preamble
    a_rail = 6.0 * gen.amplitude;
    kd = 0.9 * a_rail * a_rail / 4096.0;
    desc = '0;
    desc.kind = DESC_START;
    desc.prof.acq.preamble_len = 14'(gen.preamble_len);
    desc.acq.index_frac = 8'd100;
    desc.acq.freq = 32'($rtoi((gen.freq + 0.0001) * (2.0 ** 32)));
    desc.acq.phase = 16'($rtoi((gen.phase0 + 0.02) * 65536.0));
    if (!$value$plusargs("TIM_KP=%f", tim_kp)) tim_kp = 0.002;
    if (!$value$plusargs("TIM_KI=%f", tim_ki)) tim_ki = 0.000002;
    desc.prof.tim.kp = gain_of(tim_kp / kd * (2.0 ** 32));
    desc.prof.tim.ki = gain_of(tim_ki / kd * (2.0 ** 32));
    wn = 0.01 / 0.7845;
    scale = (2.0 ** 32) / (2.0 * PI * a_rail);
    desc.prof.pll.pre_k1 = gain_of(2.4 * wn * scale);
    desc.prof.pll.pre_k2 = gain_of(1.1 * wn * wn * scale);
    // The rate accumulator is left to the tracking gains: over a short
    // preamble at low Es/N0 it only picks up noise
    desc.prof.pll.pre_k3 = '0;

    // The loop delay widens the loop by about 2% at Bn 0.001, so wn is
    // corrected until the loaded gains give the requested bandwidth.
    wn = bn / 0.7845;
    scale = (2.0 ** 32) / (2.0 * PI * a_rail * a_rail / 16384.0);
    for (int pass = 0; pass < 4; pass++) begin
      desc.prof.pll.trk_k1 = gain_of(2.4 * wn * scale);
      desc.prof.pll.trk_k2 = gain_of(1.1 * wn * wn * scale);
      desc.prof.pll.trk_k3 = gain_of(wn * wn * wn * scale);
      bn_loaded =
          noise_bandwidth(desc.prof.pll.trk_k1, desc.prof.pll.trk_k2, desc.prof.pll.trk_k3, a_rail);
      wn = wn * bn / bn_loaded;
    end
    if ($test$plusargs("TIM_OPEN")) begin
      desc.prof.tim.kp = '0;
      desc.prof.tim.ki = '0;
    end
    desc.prof.pll.dd_mode = 1'b0;
    desc.prof.pll.lock_threshold = 8'd64;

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

    // Channel and loop input
    // Es/N0 at the loop input counts the timing unit's losses (interpolation,
    // timing jitter) as noise, and the detector gain uses the amplitude seen there.
    amp_seen = input_in_phase / (input_count > 0 ? input_count : 1);
    noise_seen = (input_in_phase_sq + input_quadrature_sq) / (input_count > 0 ? input_count : 1)
        - amp_seen * amp_seen;
    esn0_seen = 10.0 * $log10(amp_seen * amp_seen / noise_seen);
    bn_seen =
        noise_bandwidth(desc.prof.pll.trk_k1, desc.prof.pll.trk_k2, desc.prof.pll.trk_k3, amp_seen);
    $display(
        "loop: channel Es/N0 %.2f dB at the matched filter, noise correlation %.4f one symbol apart, %0d of %0d rail values clipped",
        gen.channel_esn0_db(), gen.noise_symbol_correlation(), gen.clipped, 2 * gen.noise_count);
    $display(
        "loop: carrier loop input over %0d symbols: amplitude %.1f (%.4f of nominal), Es/N0 %.2f dB, quadrature noise correlation %.4f one symbol apart",
        input_count, amp_seen, amp_seen / a_rail, esn0_seen,
        input_quadrature_lag / input_quadrature_sq);
    $display("loop: tracking Bn %.6f with the nominal amplitude, %.6f with the amplitude seen",
             bn_loaded, bn_seen);

    // Linearized prediction with the Costas squaring loss at the loop's own bandwidth
    esn0 = 10.0 ** (esn0_db / 10.0);
    predicted = $sqrt(bn_seen / esn0 * (1.0 + 1.0 / (2.0 * esn0))) / (2.0 * PI);
    rms_deg = $sqrt(sum_sq / (measured > 0 ? measured : 1)) * 360.0;
    mean_deg = sum_error / (measured > 0 ? measured : 1) * 360.0;
    pred_deg = predicted * 360.0;
    $display("loop: %0d symbols measured, Es/N0 %.1f dB, Bn %.4f, rate %.0f ppm, Doppler rate %g",
             measured, esn0_db, bn, rate_ppm, doppler_rate);
    $display(
        "loop: RMS phase error %.3f degrees (mean %.3f), linearized prediction %.3f degrees, ratio %.3f",
        rms_deg, mean_deg, pred_deg, rms_deg / pred_deg);
    $display("loop: slips seen %0d, unique-word slips %0d, locked %0d, tim_rate %0d", slips_seen,
             desc.res.slips, desc.res.locked, desc.res.tim_rate);
    checks++;
    if (measured < min_measured) begin
      errors++;
      $error("too few symbols measured: %0d, at least %0d expected", measured, min_measured);
    end
    checks++;
    if (gen.channel_esn0_db() > esn0_db + 0.1 || gen.channel_esn0_db() < esn0_db - 0.1) begin
      errors++;
      $error("channel Es/N0 %.2f dB is not the requested %.2f dB", gen.channel_esn0_db(), esn0_db);
    end
    checks++;
    if (gen.clipped * 10000 > 2 * gen.noise_count) begin
      errors++;
      $error("%0d of %0d rail values clipped", gen.clipped, 2 * gen.noise_count);
    end
    checks++;
    if (slips_seen != 0 || desc.res.slips != 0) begin
      errors++;
      $error("cycle slips: %0d seen, %0d counted", slips_seen, desc.res.slips);
    end
    checks++;
    if (rms_deg > pred_deg * (1.0 + limit_ratio) || rms_deg < pred_deg * (1.0 - limit_ratio)) begin
      errors++;
      $error("RMS phase error %.3f degrees outside %.0f%% of %.3f", rms_deg, limit_ratio * 100.0,
             pred_deg);
    end
    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
