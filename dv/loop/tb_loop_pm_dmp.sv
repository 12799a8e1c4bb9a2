// PM chain harness: timing, carrier and demapper units in series on PCM/PM bursts
module tb_loop_pm_dmp;
  import bdg_pkg::*;
  import loop_pm_gen_pkg::*;
  import loop_pm_code_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  task automatic drive_tick();
    @(posedge clk);
    #1;
  endtask

  bdg_link_if #(.DATA_W($bits(bdg_sample_t))) replay ();
  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) tim_to_pll ();
  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) pll_to_dmp ();
  bdg_link_if #(.DATA_W(LLR_W)) llr_link ();
  bdg_hdr_if hdr ();
  bdg_done_if done ();
  bdg_mem_if #(
      .ADDR_W(MODCOD_ADDR_W),
      .DATA_W($bits(bdg_modcod_t))
  ) modcod_rd ();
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
      .out_link(pll_to_dmp),
      .hdr     (hdr),
      .cfg     (cfg)
  );

  bdg_dmp u_dmp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_link  (pll_to_dmp),
      .out_link (llr_link),
      .hdr      (hdr),
      .done     (done),
      .modcod_rd(modcod_rd),
      .cfg      (cfg)
  );

  localparam int LOOP_DELAY = 8;
  localparam int ITER_CAP = 25;
  localparam int NORM = 12;
  localparam int LLR_SCALE = 16;

  pm_burst_gen gen;
  pm_burst_gen twin;
  bdg_tb_code code;
  bdg_modcod_t entry;
  bdg_cfg_t cfg_value;
  int errors = 0;
  int checks = 0;
  int max_clocks;

  // Settings
  string test_name;
  real esn0_db;
  real mod_index;
  int sc_cycles;
  int preamble_len;
  real bias_limit_db;
  int arm_shift;
  real bin;

  // Records of the burst in flight
  real chip_re[$];
  real chip_im[$];
  real sym_i[$];
  real sym_q[$];
  int llr[$];
  real noisy_i[];
  real noisy_q[];
  real clean_i[];
  real clean_q[];
  bdg_desc_t end_desc;
  int ends = 0;

  // Modcod port: the one entry at every address, a clock after the request
  bit pending = 1'b0;
  always begin
    @(posedge clk);
    #2;
    if (!rst_n) begin
      modcod_rd.req_ready = 1'b0;
      modcod_rd.rsp_valid = 1'b0;
      pending = 1'b0;
    end else begin
      modcod_rd.rsp_valid = pending;
      modcod_rd.rsp_rdata = entry;
      modcod_rd.req_ready = 1'b1;
      pending = modcod_rd.req_valid;
    end
  end

  // Sinks
  always begin
    drive_tick();
    llr_link.ready = 1'b1;
    llr_link.desc_ready = 1'b1;
    done.ready = 1'b1;
  end

  // Monitors: chips into the carrier unit, its symbols, the LLRs and the demapper's END
  always @(posedge clk) begin
    if (rst_n && tim_to_pll.valid && tim_to_pll.ready) begin
      bdg_symbol_t y;
      y = tim_to_pll.data;
      chip_re.push_back(real'(y.i));
      chip_im.push_back(real'(y.q));
    end
    if (rst_n && pll_to_dmp.valid && pll_to_dmp.ready) begin
      bdg_symbol_t z;
      z = pll_to_dmp.data;
      sym_i.push_back(real'(z.i));
      sym_q.push_back(real'(z.q));
    end
    if (rst_n && llr_link.valid && llr_link.ready) llr.push_back(int'($signed(llr_link.data)));
    if (rst_n && llr_link.desc_valid && llr_link.desc_ready && llr_link.desc.kind == DESC_END) begin
      end_desc = llr_link.desc;
      ends++;
    end
  end

  // Cycle watchdog
  initial begin
    forever begin
      repeat (100000) @(posedge clk);
      if (max_clocks > 0 && $time / 10 > max_clocks) begin
        $error("watchdog: %0d clocks", max_clocks);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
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

  function automatic int shift_of(int n);
    if (n <= 1) return 1;
    if (n <= 2) return 2;
    if (n <= 4) return 3;
    if (n <= 8) return 4;
    return 5;
  endfunction

  // Noise bandwidth per symbol of the loaded carrier gains, from the loop's impulse response with
  // the loop delay, for a carrier of amp per chip on the rails
  function automatic real noise_bandwidth(bdg_gain_t k1, bdg_gain_t k2, bdg_gain_t k3, real amp);
    real kd_cycle, g1, g2, g3, theta, freq, rate, delayed, sum;
    real error[LOOP_DELAY];
    kd_cycle = 2.0 * PI * real'(2 * sc_cycles) * amp / (2.0 ** arm_shift);
    g1 = gain_value(k1) * kd_cycle / (2.0 ** 32);
    g2 = gain_value(k2) * kd_cycle * real'(2 * sc_cycles) / (2.0 ** 32);
    g3 = gain_value(k3) * kd_cycle * real'(2 * sc_cycles) / (2.0 ** 32);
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

  // FFT bin of the acquisition profile in cycles per chip: L from 8 and 64 or 128 points, L
  // doubled until L x FFT covers the preamble's chips
  function automatic real bin_of_profile();
    int chips;
    int seg_len;
    int fft_log2;
    chips = 2 * sc_cycles * preamble_len;
    seg_len = 8;
    fft_log2 = 6;
    while (seg_len * (1 << fft_log2) < chips) begin
      if (fft_log2 < 7) fft_log2++;
      else seg_len *= 2;
    end
    return 1.0 / real'(seg_len * (1 << fft_log2));
  endfunction

  // Burst and its noise-free twin with the same symbols; payload of encoded random blocks
  function automatic void make_burst(int codewords, output bit sent[][]);
    bit air[];
    int first;
    gen = new();
    gen.esn0_db = esn0_db;
    gen.mod_index = mod_index;
    gen.sc_cycles = sc_cycles;
    gen.preamble_len = preamble_len;
    gen.rate_ppm = real'($urandom_range(0, 40)) - 20.0;
    gen.freq = (real'($urandom_range(0, 2000)) - 1000.0) * 2.0e-6;
    gen.phase0 = real'($urandom_range(0, 999)) / 1000.0;
    gen.pre_poly = cfg_value.pre_poly;
    gen.pre_seed = cfg_value.pre_seed;
    gen.unique_word = cfg_value.unique_word;
    gen.codewords = codewords;
    gen.payload_symbols = code.tx_bits();
    gen.start_offset = 8.0 + 100.0 / 256.0;
    gen.start();
    sent = new[codewords];
    for (int c = 0; c < codewords; c++) begin
      sent[c] = new[code.info_bits()];
      for (int n = 0; n < code.info_bits(); n++) sent[c][n] = 1'($urandom());
      code.encode_air(sent[c], air);
      first = preamble_len + 128 + c * (64 + code.tx_bits()) + 64;
      foreach (air[s]) gen.sym[first+s] = air[s] ? -1.0 : 1.0;
    end

    twin = new();
    twin.esn0_db = 300.0;
    twin.mod_index = gen.mod_index;
    twin.sc_cycles = gen.sc_cycles;
    twin.preamble_len = gen.preamble_len;
    twin.rate_ppm = gen.rate_ppm;
    twin.freq = gen.freq;
    twin.phase0 = gen.phase0;
    twin.pre_poly = gen.pre_poly;
    twin.pre_seed = gen.pre_seed;
    twin.unique_word = gen.unique_word;
    twin.codewords = gen.codewords;
    twin.payload_symbols = gen.payload_symbols;
    twin.start_offset = gen.start_offset;
    twin.start();
    twin.sym = gen.sym;
  endfunction

  // START descriptor with the acquisition seeds: frequency off by freq_error bins, and the data
  // arm's phase off by phase_error cycles
  function automatic bdg_desc_t start_desc(int burst_id, real freq_error, real phase_error);
    bdg_desc_t d;
    real scale;
    real wn;
    real a_carrier;
    real tim_kd;
    real a_arm;
    real bn_loaded;
    d = '0;
    d.kind = DESC_START;
    d.burst_id = BURST_ID_W'(burst_id);
    d.prof.acq.preamble_len = 14'(preamble_len);
    d.prof.carrier.mode = CARRIER_PM;
    d.prof.carrier.sc_cycles = SC_CYCLES_W'(sc_cycles);
    d.prof.dmp.m2m4_log2 = 4'd14;
    d.prof.dmp.llr_scale = 8'(LLR_SCALE);
    d.acq.index_frac = 8'd100;
    d.acq.freq = 32'($rtoi((gen.freq / real'(2 * sc_cycles) + freq_error * bin) * (2.0 ** 32)));
    d.acq.phase = 16'($rtoi((gen.phase0 + 1.25 + phase_error) * 65536.0) % 65536);

    // Timing per chip, as in the PM loop harness
    a_arm = 6.0 * gen.amplitude * $sin(mod_index) * 4.0 / PI;
    tim_kd = PI * a_arm * a_arm / 4096.0;
    d.prof.tim.kp = gain_of(0.0002 / tim_kd * (2.0 ** 32));
    d.prof.tim.ki = gain_of(0.00000002 / tim_kd * (2.0 ** 32));

    // Carrier loop of the implementation-loss point: Bn T 0.005 over the preamble, 0.001 after
    a_carrier = 6.0 * gen.amplitude * $cos(mod_index);
    scale = (2.0 ** 32) / (2.0 * PI * real'(2 * sc_cycles) * a_carrier / (2.0 ** arm_shift));
    wn = 0.005 / 0.7845;
    d.prof.pll.pre_k1 = gain_of(2.4 * wn * scale);
    d.prof.pll.pre_k2 = gain_of(1.1 * wn * wn * scale / real'(2 * sc_cycles));
    d.prof.pll.pre_k3 = '0;
    wn = 0.001 / 0.7845;
    for (int pass = 0; pass < 4; pass++) begin
      d.prof.pll.trk_k1 = gain_of(2.4 * wn * scale);
      d.prof.pll.trk_k2 = gain_of(1.1 * wn * wn * scale / real'(2 * sc_cycles));
      d.prof.pll.trk_k3 = gain_of(wn * wn * wn * scale / real'(2 * sc_cycles));
      bn_loaded =
          noise_bandwidth(d.prof.pll.trk_k1, d.prof.pll.trk_k2, d.prof.pll.trk_k3, a_carrier);
      wn = wn * 0.001 / bn_loaded;
    end
    d.prof.pll.dd_mode = 1'b0;
    d.prof.pll.lock_threshold = 8'd28;
    return d;
  endfunction

  task automatic send_desc(bdg_desc_t d);
    replay.desc = d;
    replay.desc_valid = 1'b1;
    #1;
    while (!replay.desc_ready) begin
      drive_tick();
      #1;
    end
    drive_tick();
    replay.desc_valid = 1'b0;
  endtask

  // START, samples up to count (the whole burst when 0), END, and the demapper's END
  task automatic run_burst(bdg_desc_t d, int count);
    int s_i;
    int s_q;
    int t_i;
    int t_q;
    int seen;
    bdg_sample_t sample;
    chip_re.delete();
    chip_im.delete();
    sym_i.delete();
    sym_q.delete();
    llr.delete();
    if (count == 0) count = gen.samples_total();
    noisy_i = new[count];
    noisy_q = new[count];
    clean_i = new[count];
    clean_q = new[count];
    seen = ends;
    send_desc(d);
    for (int n = 0; n < count; n++) begin
      gen.next(s_i, s_q);
      twin.next(t_i, t_q);
      noisy_i[n] = real'(s_i);
      noisy_q[n] = real'(s_q);
      clean_i[n] = real'(t_i);
      clean_q[n] = real'(t_q);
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
    d.kind = DESC_END;
    send_desc(d);
    while (ends == seen) drive_tick();
  endtask

  // Energy of the fundamental over symbols first to last of the stored samples, signal from the
  // noise-free twin and noise from the difference, each projected on cos(pi t) over the
  // symbol's 2N chips (t in chips from the first chip's centre) and scaled to unit energy
  function automatic real realized_esf(int first, int last);
    real signal;
    real noise;
    real t;
    real w;
    real sr;
    real si;
    real nr;
    real ni;
    real norm;
    int  n_first;
    int  n_last;
    signal = 0.0;
    noise  = 0.0;
    for (int k = first; k <= last; k++) begin
      n_first = $rtoi($ceil(gen.start_offset + (real'(2 * sc_cycles * k) - 0.5) * gen.period));
      n_last =
          $rtoi($ceil(gen.start_offset + (real'(2 * sc_cycles * (k + 1)) - 0.5) * gen.period)) - 1;
      sr = 0.0;
      si = 0.0;
      nr = 0.0;
      ni = 0.0;
      norm = 0.0;
      for (int n = n_first; n <= n_last; n++) begin
        t = (real'(n) - gen.start_offset) / gen.period;
        w = $cos(PI * t);
        sr += w * clean_i[n];
        si += w * clean_q[n];
        nr += w * (noisy_i[n] - clean_i[n]);
        ni += w * (noisy_q[n] - clean_q[n]);
        norm += w * w;
      end
      signal += (sr * sr + si * si) / norm;
      noise += (nr * nr + ni * ni) / norm;
    end
    return signal / noise;
  endfunction

  // Symbols of the data arm with the generator's carrier taken out of every chip, turned by -90
  // degrees as the carrier unit turns its output
  function automatic void genie_symbols(int count, output real gi[], output real gq[]);
    real ph;
    real re;
    real im;
    real dr;
    real di;
    int  c;
    gi = new[count];
    gq = new[count];
    for (int k = 0; k < count; k++) begin
      dr = 0.0;
      di = 0.0;
      for (int j = 0; j < 2 * sc_cycles; j++) begin
        c = 2 * sc_cycles * k + j;
        if (c >= chip_re.size()) break;
        ph = -2.0 * PI * gen.carrier(real'(c));
        re = chip_re[c] * $cos(ph) - chip_im[c] * $sin(ph);
        im = chip_re[c] * $sin(ph) + chip_im[c] * $cos(ph);
        dr += (j % 2 == 0) ? re : -re;
        di += (j % 2 == 0) ? im : -im;
      end
      gi[k] = di;
      gq[k] = -dr;
    end
  endfunction

  // Demapper's preamble estimate of a PM burst over symbols P - N to P - 1, N = P - floor(P / 2),
  // on the complex amplitude: Es = (M - S2) / (N (N - 1)) and N0 = (N S2 - M) / (N (N - 1))
  function automatic void preamble_estimate(real zi[], real zq[], output real amp, output real n0);
    real s1i;
    real s1q;
    real s2;
    real m;
    real n;
    s1i = 0.0;
    s1q = 0.0;
    s2  = 0.0;
    for (int k = preamble_len / 2; k < preamble_len; k++) begin
      s1i += gen.sym[k] * zi[k];
      s1q += gen.sym[k] * zq[k];
      s2 += zi[k] * zi[k] + zq[k] * zq[k];
    end
    n   = real'(preamble_len - preamble_len / 2);
    m   = s1i * s1i + s1q * s1q;
    amp = (m > s2) ? $sqrt((m - s2) / (n * (n - 1.0))) : 0.0;
    n0  = (n * s2 - m) / (n * (n - 1.0));
  endfunction

  // 6-bit LLRs of the payload of codeword c by the demapper's rule
  function automatic void payload_llrs(real zi[], int c, real gain, output int out[]);
    int  first;
    real v;
    out   = new[code.tx_bits()];
    first = preamble_len + 128 + c * (64 + code.tx_bits()) + 64;
    foreach (out[s]) begin
      v = $floor(zi[first+s] * gain + 0.5);
      if (v > 31.0) v = 31.0;
      if (v < -31.0) v = -31.0;
      out[s] = int'(v);
    end
  endfunction

  function automatic bit decodes(int air_llr[], bit sent[], output int iterations);
    bit randomized[];
    bit parity_ok;
    code.decode_air(air_llr, ITER_CAP, NORM, randomized, iterations, parity_ok);
    if (!parity_ok) return 0;
    foreach (sent[n]) if (randomized[n] != sent[n]) return 0;
    return 1;
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  // Preamble estimate of the block against the realized Es_f/N0 of its window, over bursts
  // that end after the header, with acquisition seeds off by up to 0.3 bin and an eighth of a turn
  task automatic test_bias(int bursts);
    bdg_desc_t d;
    bit sent[][];
    real freq_error;
    real phase_error;
    real realized_db;
    real block_db;
    real amp;
    real n0;
    real formula;
    real block;
    real bias[$];
    real genie_bias;
    real gi[];
    real gq[];
    real mean;
    real spread;
    real low;
    real high;
    int count;
    genie_bias = 0.0;
    for (int b = 0; b < bursts; b++) begin
      make_burst(1, sent);
      freq_error = -0.3 + 0.6 * real'(b) / real'(bursts - 1);
      phase_error = (real'($urandom_range(0, 1000)) - 500.0) / 4000.0;
      d = start_desc(b, freq_error, phase_error);
      count = $rtoi(gen.start_offset + real'((preamble_len + 136) * 2 * sc_cycles) * gen.period);
      run_burst(d, count);

      realized_db = db(realized_esf(preamble_len / 2, preamble_len - 1));
      block = real'(end_desc.res.snr_pre) / 256.0;
      block_db = (block > 0.0) ? db(block) : -99.0;
      preamble_estimate(sym_i, sym_q, amp, n0);
      formula = (n0 > 0.0) ? amp * amp / n0 : 0.0;
      bias.push_back(block_db - realized_db);
      genie_symbols(preamble_len, gi, gq);
      preamble_estimate(gi, gq, amp, n0);
      genie_bias += db(amp * amp / n0) - realized_db;
      $display(
          "pm chain: burst %0d seeds %.2f bin %.3f cycle, preamble SNR %.2f dB (formula on the same symbols %.2f dB, %.2f dB with the true carrier), realized Es_f/N0 %.2f dB, bias %.2f dB, locked %0d",
          b, freq_error, phase_error, block_db, db(formula), db(amp * amp / n0), realized_db,
          bias[$], end_desc.res.locked);
      check(sym_i.size() >= preamble_len + 128, $sformatf(
            "burst %0d: %0d symbols from the carrier unit", b, sym_i.size()));
      check(end_desc.res.snr_pre > 0, $sformatf("burst %0d: no preamble SNR", b));
      // Status value against the estimate on the same symbols, within 1% or 2 LSB. The
      // demapper's arithmetic itself is tested on its own unit.
      check(bdg_dsp::abs_real(block * 256.0 - formula * 256.0) <= 2.0 || bdg_dsp::abs_real(
            block - formula) <= 0.01 * formula, $sformatf(
            "burst %0d: preamble SNR %0d, the demapper's formula gives %.1f",
            b,
            end_desc.res.snr_pre,
            formula * 256.0
            ));
    end

    mean = 0.0;
    low  = bias[0];
    high = bias[0];
    foreach (bias[b]) begin
      mean += bias[b];
      if (bias[b] < low) low = bias[b];
      if (bias[b] > high) high = bias[b];
    end
    mean /= real'(bias.size());
    spread = 0.0;
    foreach (bias[b]) spread += (bias[b] - mean) ** 2;
    spread = $sqrt(spread / real'(bias.size() - 1));
    $display(
        "pm chain: preamble SNR bias over %0d bursts %.2f dB mean, %.2f dB standard deviation, from %.2f to %.2f dB (limit %.2f dB on the mean)",
        bias.size(), mean, spread, low, high, bias_limit_db);
    $display("pm chain: the same estimate with the true carrier phase, bias %.2f dB mean",
             genie_bias / real'(bursts));
    check(bdg_dsp::abs_real(mean) <= bias_limit_db, $sformatf(
          "preamble SNR bias %.2f dB, more than %.2f dB", mean, bias_limit_db));
  endtask

  // Frequency seed 0.3 bin off (both signs), with the phase seed off as acquisition leaves it
  // when its estimate sits on the bin centre, and then 0.3 of a turn off so that the carrier
  // check turns the NCO. Every codeword that decodes with the true carrier phase must decode
  // through the carrier unit and demapper.
  task automatic test_seed(int codewords);
    bdg_desc_t d;
    bit sent[][];
    real freq_error;
    real phase_error;
    real gi[];
    real gq[];
    real amp;
    real n0;
    int block_llr[];
    int genie_llr[];
    int iterations;
    int genie_ok;
    int both_ok;
    bit genie;
    bit chain;
    genie_ok = 0;
    both_ok  = 0;
    for (int b = 0; b < 4; b++) begin
      make_burst(codewords, sent);
      freq_error = (b % 2 == 0) ? 0.3 : -0.3;
      phase_error = (b < 2) ? -freq_error / 2.0 : freq_error;
      d = start_desc(b, freq_error, phase_error);
      run_burst(d, 0);
      check(llr.size() == codewords * code.tx_bits(), $sformatf(
            "burst %0d: %0d LLRs, %0d expected", b, llr.size(), codewords * code.tx_bits()));
      if (llr.size() != codewords * code.tx_bits()) continue;

      genie_symbols(sym_i.size(), gi, gq);
      preamble_estimate(gi, gq, amp, n0);
      $display(
          "pm chain: burst %0d seeds %.2f bin %.2f cycle, preamble SNR %.2f dB (true carrier %.2f dB), realized %.2f dB, locked %0d, slips %0d",
          b, freq_error, phase_error, db(real'(end_desc.res.snr_pre) / 256.0), db(amp * amp / n0),
          db(realized_esf(preamble_len / 2, preamble_len - 1)), end_desc.res.locked,
          end_desc.res.slips);
      for (int c = 0; c < codewords; c++) begin
        block_llr = new[code.tx_bits()];
        foreach (block_llr[s]) block_llr[s] = llr[c*code.tx_bits()+s];
        chain = decodes(block_llr, sent[c], iterations);
        payload_llrs(gi, c, 4.0 * amp / n0 * real'(LLR_SCALE) / 16.0, genie_llr);
        genie = decodes(genie_llr, sent[c], iterations);
        $display(
            "pm chain: burst %0d codeword %0d decodes %0d through the chain, %0d with the true carrier",
            b, c, chain, genie);
        genie_ok += genie;
        both_ok += genie && chain;
        check(chain || !genie, $sformatf(
              "burst %0d codeword %0d decodes with the true carrier phase but not through the chain",
              b,
              c
              ));
      end
    end
    $display(
        "pm chain: %0d codewords decode with the true carrier phase, %0d of them through the chain",
        genie_ok, both_ok);
    check(genie_ok > 0, "no codeword decodes with the true carrier phase");
  endtask

  initial begin
    int bursts;
    int codewords;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bias";
    if (!$value$plusargs("ESN0=%f", esn0_db)) esn0_db = 3.0;
    if (!$value$plusargs("INDEX=%f", mod_index)) mod_index = 1.2;
    if (!$value$plusargs("SC_CYCLES=%d", sc_cycles)) sc_cycles = 8;
    if (!$value$plusargs("PREAMBLE=%d", preamble_len)) preamble_len = 512;
    if (!$value$plusargs("BURSTS=%d", bursts)) bursts = 12;
    if (!$value$plusargs("CODEWORDS=%d", codewords)) codewords = (test_name == "bias") ? 1 : 3;
    if (!$value$plusargs("BIAS_LIMIT=%f", bias_limit_db)) bias_limit_db = 0.5;
    if (!$value$plusargs("MAX_CLOCKS=%d", max_clocks)) max_clocks = 40_000_000;
    arm_shift = shift_of(sc_cycles);
    bin = bin_of_profile();

    cfg_value = '0;
    cfg_value.pre_poly = 24'h00B400;
    cfg_value.pre_seed = 24'h00ACE1;
    cfg_value.unique_word = 64'h1ACF_FC1D_5A3C_96E1;
    cfg.cfg = cfg_value;
    code = new("r12_k1024");
    code.load_shipped(0);
    code.codewords = codewords;
    entry = code.entry();

    replay.valid = 1'b0;
    replay.desc_valid = 1'b0;
    replay.data = '0;
    rst_n = 1'b0;
    repeat (5) drive_tick();
    rst_n = 1'b1;
    drive_tick();

    case (test_name)
      "bias":  test_bias(bursts);
      "seed":  test_seed(codewords);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
