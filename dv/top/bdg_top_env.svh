// Environment: drivers, model, host and scoreboard, and the top-level tests

class bdg_top_env;

  virtual bdg_tb_axil_if axil_vif;
  virtual bdg_tb_axi_if #(.ADDR_W(40)) axi_vif;
  virtual bdg_tb_iq_if iq_vif;

  int seed;
  bdg_rng rng;
  bdg_air_cfg air;
  bdg_burst_gen gen;
  bdg_axil_master bus;
  bdg_axi_mem memory;
  bdg_iq_driver iq;
  bdg_regs regs;
  bdg_scoreboard sb;
  bdg_host host;
  bdg_profile_cfg prof;
  bdg_tb_code codes[$];

  // Antenna B, the marks and the combiner, when the testbench has port B
  virtual bdg_tb_iq_if iqb_vif;
  bdg_cmb_driver cmb;
  bdg_cmb_view cmb_view;
  bdg_cmb_regs cmb_regs;
  bdg_cmb_settings cmb_cfg;

  longint unsigned frame_base = 40'h01_0000_0000;
  int frame_size = 16384;
  longint unsigned status_base = 40'h01_0010_0000;
  int status_size = 4096;

  int burst_count;
  int slot_count;

  // Files of +burst_draws_out and +burst_draws_in, opened at their first burst
  int draws_out_fd = 0;
  int draws_in_fd = 0;

  // Front-end model of the last burst that predict() ran, with its clamp counts
  bdg_fe_model predict_fe;

  function new(virtual bdg_tb_axil_if axil_vif, virtual bdg_tb_axi_if #(.ADDR_W(40)) axi_vif,
               virtual bdg_tb_iq_if iq_vif, int seed);
    this.axil_vif = axil_vif;
    this.axi_vif = axi_vif;
    this.iq_vif = iq_vif;
    this.seed = seed;
    rng = new(seed);
    air = new();
    gen = new(air, 64'(seed) * 17 + 5);
    bus = new(axil_vif, 64'(seed) * 31 + 1);
    memory = new(axi_vif, 64'(seed) * 37 + 2);
    iq = new(iq_vif, air, gen, 64'(seed) * 41 + 3);
    regs = new(bus);
    sb = new();
    host = new(bus, memory, sb);
    prof = new();
    burst_count = 0;
    slot_count = 0;
  endfunction

  function void attach_port_b(virtual bdg_tb_iq_if iqb_vif);
    this.iqb_vif = iqb_vif;
    cmb = new(iq_vif, iqb_vif, air, gen, iq, 64'(seed) * 43 + 11);
    cmb_view = new(iq, cmb);
    cmb_regs = new(bus);
    cmb_cfg = new();
  endfunction

  // -------------------------------------------------------------------------
  // Bring-up
  // -------------------------------------------------------------------------

  task automatic start();
    bus.idle();
    memory.idle();
    iq_vif.tvalid <= 1'b0;
    iq_vif.tdata <= '0;
    iq_vif.pps <= 1'b0;
    iq_vif.rst_n <= 1'b0;
    fork
      memory.run();
      iq.run();
    join_none
    if (cmb != null)
      fork
        cmb.run();
      join_none
    repeat (10) @(posedge iq_vif.clk);
    iq_vif.rst_n <= 1'b1;
    @(posedge iq_vif.clk);
  endtask

  task automatic expect_reg(bit [15:0] addr, bit [31:0] mask, bit [31:0] value, string name);
    bit [31:0] data;
    bus.read(addr, data);
    sb.check((data & mask) == (value & mask), $sformatf(
             "register %s (%04h) reads %08h, expected %08h under mask %08h",
             name,
             addr,
             data,
             value,
             mask
             ));
  endtask

  // Air settings, rings and the host
  task automatic setup_common();
    host.frame_base  = frame_base;
    host.frame_size  = frame_size;
    host.status_base = status_base;
    host.status_size = status_size;
    regs.write_air(air);
    regs.write_rings(frame_base, frame_size, status_base, status_size);

    // A frame ring byte never written reads A5, so a record cut short shows in its block
    memory.clear(frame_base, frame_size, 8'hA5);
  endtask

  task automatic enable(bit page = 0);
    bus.write(REG_CTRL, {27'h0, page, 2'b00, 1'b1, 1'b1});
  endtask

  // Stand-in 1,024-bit rate-1/2 code of the shape the specification names (Z = 128,
  // info_cols = 8, one punctured column): an accumulate chain through the parity columns
  function automatic bdg_tb_code bringup_code(string name, bit qpsk, int codewords, int base);
    bdg_tb_code code;
    int cols[$];
    int shifts[$];
    bit ends[$];
    int z;
    int lift_m;
    int pick;
    lift_m = 2;
    z = 64 * lift_m;
    // Row 0: all information columns and the punctured column 8
    for (int c = 0; c <= 8; c++) begin
      cols.push_back(c);
      shifts.push_back((c == 8) ? 0 : rng.range(0, z - 1));
      ends.push_back(c == 8);
    end
    // Rows 1 to 8: column 8, two information columns, the previous and the new parity column
    for (int r = 1; r <= 8; r++) begin
      cols.push_back(8);
      shifts.push_back(rng.range(0, z - 1));
      ends.push_back(0);
      pick = (r * 3) % 8;
      cols.push_back(pick);
      shifts.push_back(rng.range(0, z - 1));
      ends.push_back(0);
      cols.push_back((pick + 5) % 8);
      shifts.push_back(rng.range(0, z - 1));
      ends.push_back(0);
      if (r > 1) begin
        cols.push_back(8 + r - 1);
        shifts.push_back(0);
        ends.push_back(0);
      end
      cols.push_back(8 + r);
      shifts.push_back(0);
      ends.push_back(1);
    end
    code = new(name);
    code.qpsk = qpsk;
    code.codewords = codewords;
    code.code_base = base;
    code.set_code(lift_m, 9, 17, 8, 48'h100, cols, shifts, ends);
    return code;
  endfunction

  function automatic bdg_tb_code shipped_code(int idx, bit qpsk, int codewords);
    bdg_tb_code code;
    code = new();
    code.load_shipped(idx);
    code.qpsk = qpsk;
    code.codewords = codewords;
    return code;
  endfunction

  task automatic load_code(bdg_tb_code code, int page, int index);
    regs.write_code(code);
    regs.write_modcod(page, index, code.entry());
  endtask

  // Reference mode: QPSK at 25 Msym/s from 100 Msps (4 samples per symbol), R = 1, halfband,
  // P = 256, L = 8, N = 64, W = 32
  function void reference_profile();
    int value;
    prof.symbol_rate = 25.0e6;
    prof.input_rate = 100.0e6;
    prof.cic_ratio = 1;
    prof.hb_enable = 1;
    prof.preamble_len = 256;
    prof.seg_len = 8;
    prof.fft_log2 = 6;
    prof.win_sym = 32;
    prof.bin_limit = 8;
    prof.alpha_ratio = 16.0;
    prof.input_noise_rms = 2000.0;
    prof.nominal_esn0_db = 6.0;
    if ($value$plusargs("fe_latency=%d", value)) prof.fe_latency = value;
    if ($value$plusargs("cic_gain=%d", value)) prof.cic_gain = value;
    if ($value$plusargs("fir_gain=%d", value)) prof.fir_dc_gain = real'(value);
    prof.agc_target = int'(1.6 * prof.output_noise_rms());
    if ($test$plusargs("agc_hold")) prof.agc_hold = 1;
    prof.design_fir();
    air.preamble_len = prof.preamble_len;
    air.samples_per_symbol = prof.input_samples_per_symbol();
    air.clocks_per_sample = prof.clock_hz / prof.input_rate;
    air.noise_rms = prof.input_noise_rms;
    if ($test$plusargs("no_noise")) air.noise_on = 0;
    air.rolloff = prof.rolloff;
  endfunction

  // -------------------------------------------------------------------------
  // Bursts
  // -------------------------------------------------------------------------

  function bdg_burst new_burst(int esn0_centi_db, bit doppler_on, int rate_error_max_ppm = 50);
    bdg_burst b;
    b = new();
    b.code_count = codes.size();
    b.esn0_min_centi_db = esn0_centi_db;
    b.esn0_max_centi_db = esn0_centi_db;
    b.residual_max_milli_bin = doppler_on ? 3000 : 0;
    b.rate_residual_max_ppm = doppler_on ? 1000 : 0;
    b.rate_error_max_ppm = rate_error_max_ppm;
    b.doppler_max_hz = doppler_on ? 200000 : 0;
    b.doppler_rate_max_hz_s = doppler_on ? 2000000 : 0;
    // Preamble start from symbol 10 to 4 symbols before the end of the timing window
    b.arrival_max_half_symbols = 2 * prof.win_sym - 28;
    b.srandom(rng.range(1, 32'h7FFF_FFFF));
    if (!b.randomize()) $fatal(1, "burst randomization failed");
    burst_draws(b);
    b.arrival_half_symbols += 20;
    gen.build(b);
    return b;
  endfunction

  // The values that randomize() draws differ between the two simulators, so the same seed
  // sends other bursts under each. +burst_draws_out=FILE writes the ten scalars of each
  // burst of new_burst to FILE, one line a burst, and +burst_draws_in=FILE replaces them
  // with FILE's lines in order, so that one simulator's bursts run under the other.
  function void burst_draws(bdg_burst b);
    string path;
    if ($value$plusargs("burst_draws_in=%s", path)) begin
      if (draws_in_fd == 0) draws_in_fd = $fopen(path, "r");
      if (draws_in_fd == 0) $fatal(1, "burst_draws_in: cannot open %s", path);
      if ($fscanf(
              draws_in_fd,
              "%d %d %d %d %d %d %d %d %d %d",
              b.code_pick,
              b.esn0_centi_db,
              b.residual_milli_bin,
              b.rate_residual_ppm,
              b.arrival_half_symbols,
              b.arrival_frac_milli,
              b.rate_error_ppm,
              b.phase_milli_cycle,
              b.doppler_hz,
              b.doppler_rate_hz_s
          ) != 10)
        $fatal(1, "burst_draws_in: %s holds fewer bursts than the test draws", path);
    end
    if ($value$plusargs("burst_draws_out=%s", path)) begin
      if (draws_out_fd == 0) draws_out_fd = $fopen(path, "w");
      if (draws_out_fd == 0) $fatal(1, "burst_draws_out: cannot open %s", path);
      $fdisplay(draws_out_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", b.code_pick,
                b.esn0_centi_db, b.residual_milli_bin, b.rate_residual_ppm, b.arrival_half_symbols,
                b.arrival_frac_milli, b.rate_error_ppm, b.phase_milli_cycle, b.doppler_hz,
                b.doppler_rate_hz_s);
      $fflush(draws_out_fd);
    end
  endfunction

  // Window length in clocks that holds the timing window, the burst and a tail
  function longint unsigned window_clocks(bdg_burst b);
    return longint'((real'(prof.win_sym + b.total_symbols() + 24)) * air.clocks_per_symbol());
  endfunction

  // Place one burst at window start s on the next slot and build its expectation
  function void plan(bdg_burst b, longint unsigned s, longint unsigned n, int mode,
                     output bdg_expect e);
    int slot;
    slot = slot_count % SCHED_ENTRIES;
    gen.place(b, s, n, prof.bin_cycles_per_symbol());
    b.entry = slot;
    b.burst_id = burst_count & 8'hFF;
    e = new();
    e.burst_id = b.burst_id;
    e.entry = slot;
    e.profile = mode;
    e.page = 0;
    e.win_time = s;
    e.burst = b;
    e.prof = prof;
    e.expect_frames = 1;
    burst_count++;
    slot_count++;
  endfunction

  task automatic commit_schedule();
    bus.write(REG_SCHED_PROD, 32'(slot_count % 32));
  endtask

  // -------------------------------------------------------------------------
  // Model of the chain for one burst
  // -------------------------------------------------------------------------

  // Input sample described by window sample 0: the first output leaving after the window opens.
  // The front end gives an output after every decim-th input from the window start on.
  function longint window_first_input(bdg_burst b);
    longint n0;
    longint k;
    real open_clock;
    real accept;
    int d;
    int decim;
    n0 = iq.first_sample_at(real'(b.win_start));
    d = int'(prof.delay_samples());
    decim = prof.cic_ratio * (prof.hb_enable ? 2 : 1);
    open_clock = real'(b.win_start) + real'(prof.group_delay() - prof.fe_latency);
    k = decim - 1;
    forever begin
      accept = real'(iq.accept_clock(n0 + k));
      if (accept > open_clock) break;
      k += decim;
    end
    return n0 + k - d;
  endfunction

  // Es/N0 of the sent samples over symbols [first, last): the burst's signal and the noise
  // apart, each through the front end at a fixed gain, at the true symbol instants
  function real realized_esn0(bdg_burst b, longint n0, int skip, real truth_index, int first,
                              int last);
    bdg_fe_model fe;
    bdg_cvec x;
    bdg_cvec clean;
    bdg_cvec noise;
    bdg_cvec y_signal;
    bdg_cvec y_noise;
    int decimation;
    int count;
    real period;
    real t;
    real sr;
    real si;
    real nr;
    real ni;
    real amp;
    real power;
    bit noise_on;

    decimation = prof.cic_ratio * (prof.hb_enable ? 2 : 1);
    period = 2.0 * b.symbol_period / air.clocks_per_symbol();
    count = (skip + int'(truth_index + period * real'(last)) + 64) * decimation;
    x = new();
    iq.samples(n0, count, x);
    clean = new();
    noise_on = air.noise_on;
    air.noise_on = 0;
    iq.samples(n0, count, clean);
    air.noise_on = noise_on;
    noise = new(count);
    foreach (noise.re[n]) begin
      noise.re[n] = x.re[n] - clean.re[n];
      noise.im[n] = x.im[n] - clean.im[n];
    end

    fe = new();
    fe.set_profile(prof);
    fe.agc_hold = 1;

    // The sent Es/N0 is taken through a linear front end: clamping the signal and the noise
    // apart would describe neither the sent samples nor what the clamps do to their sum
    fe.clamp_rails = 0;
    y_signal = new();
    y_noise = new();
    fe.run(clean, b.predicted_freq * air.clocks_per_sample,
           b.predicted_rate * air.clocks_per_sample * air.clocks_per_sample, y_signal);
    fe.run(noise, 0.0, 0.0, y_noise);

    amp   = 0.0;
    power = 0.0;
    for (int k = first; k < last; k++) begin
      t = real'(skip) + truth_index + period * real'(k);
      bdg_tb_timing_loop::value_at(y_signal, t, sr, si);
      bdg_tb_timing_loop::value_at(y_noise, t, nr, ni);
      amp += $sqrt(sr * sr + si * si);
      power += nr * nr + ni * ni;
    end
    amp /= real'(last - first);
    return 10.0 * $log10(amp * amp * real'(last - first) / power);
  endfunction

  function void predict(bdg_expect e);
    bdg_burst b;
    bdg_fe_model fe;
    bdg_acq_model acq;
    bdg_acq_result res;
    bdg_track_model trk;
    bdg_cvec x;
    bdg_cvec y;
    bdg_cvec win;
    longint n0;
    longint nw;
    int skip;
    int count;
    int total;
    real known_re[];
    real known_im[];
    bit qpsk_from[];
    int uw_at[$];
    real uw_re[];
    int h;
    real header[32];
    real metric;
    bit [5:0] index;
    int llr[];
    int at;
    real gain;
    real scale;
    int payload_at[$];
    real gains[];
    bit randomized[];
    int iterations;
    bit parity_ok;
    int errors;
    real truth_index;
    int decim;
    real lead;
    real offset;

    b = e.burst;
    decim = prof.cic_ratio * (prof.hb_enable ? 2 : 1);
    n0 = iq.first_sample_at(real'(b.win_start));
    nw = window_first_input(b);

    // The model's outputs fall on every decim-th input from n0, so n0 moves back to put one
    // on nw, which only a filter delay that is no multiple of decim needs
    n0 = nw - longint'(decim) * ((nw - n0 + longint'(decim) - 1) / longint'(decim));
    count = int'(b.win_length / air.clocks_per_sample) + 200;
    x = new();
    iq.samples(n0, count, x);
    fe = new();
    fe.set_profile(prof);
    y = new();
    fe.run(x, b.predicted_freq * air.clocks_per_sample,
           b.predicted_rate * air.clocks_per_sample * air.clocks_per_sample, y);
    predict_fe = fe;
    $display("model: burst %0d front-end clamps +I -I +Q -Q: %s", b.burst_id, fe.clamp_report());
    prof.agc_payload_gain = prof.agc_hold ? 1.0 : fe.agc_gain;
    skip = int'(nw - n0) / decim;
    win = new(y.size() - skip);
    foreach (win.re[m]) begin
      win.re[m] = y.re[m+skip];
      win.im[m] = y.im[m+skip];
    end

    // Acquisition
    acq = new();
    acq.preamble_len = prof.preamble_len;
    acq.seg_len = prof.seg_len;
    acq.fft_size = prof.fft_size();
    acq.win_sym = prof.win_sym;
    acq.bin_limit = prof.bin_limit;
    acq.alpha = prof.alpha_ratio;
    acq.set_preamble(air.pre_poly, air.pre_seed);
    res = new();
    acq.search(win, res);
    e.model_cfar_ratio = res.peak * res.cells / (acq.alpha * res.noise_sum);
    // With an even R the filters' delay ends in half an input sample, which nw rounds away,
    // and the model's boxcars lead by half an input sample each. Both move the model's
    // window against window sample 0.
    offset = real'(int'(prof.delay_samples())) - prof.delay_samples();
    lead = (prof.cic_ratio % 2 == 0) ? 2.5 : 0.0;
    truth_index = (b.arrival_time - (iq.t0 + (real'(nw) + offset) * air.clocks_per_sample)) /
        (real'(decim) * air.clocks_per_sample);
    e.model_index = res.index + (lead - offset) / real'(decim);
    e.model_freq = res.freq;
    e.model_detect = res.detect;
    e.truth_index = truth_index;
    e.truth_arrival = real'(b.win_start) + truth_index * prof.sample_period_clocks();
    e.expected_arrival = real'(b.win_start) + e.model_index * prof.sample_period_clocks();
    $display("model: burst %0d detect %0d index %.4f (truth %.4f) bin %0d freq %.3e (truth %.3e)",
             b.burst_id, res.detect, e.model_index, truth_index, res.bin, res.freq,
             b.residual_cycles_per_symbol(b.arrival_time, air.clocks_per_symbol()));

    // Tracking from the acquisition seeds
    total = b.total_symbols();
    known_re = new[total];
    known_im = new[total];
    qpsk_from = new[total];
    uw_re = new[64];
    for (int k = 0; k < 64; k++) uw_re[k] = air.unique_word[k] ? -1.0 : 1.0;
    foreach (known_re[k]) begin
      known_re[k]  = (k < prof.preamble_len) ? b.sym_re[k] : 0.0;
      known_im[k]  = 0.0;
      qpsk_from[k] = (k >= prof.preamble_len + HEADER_SYMBOLS) && b.code.qpsk;
    end
    at = prof.preamble_len + HEADER_SYMBOLS;
    for (int c = 0; c < b.code.codewords; c++) begin
      uw_at.push_back(at);
      for (int k = 0; k < 64; k++) qpsk_from[at+k] = 0;
      at += 64 + b.code.payload_symbols();
    end
    // Loop bandwidths of the profile, with the preamble's rate gain at 0 as it is programmed
    trk = new();
    bdg_profile_cfg::third_order(prof.pll_pre_bn, trk.pre_k1, trk.pre_k2, trk.pre_k3);
    trk.pre_k3 = 0.0;
    bdg_profile_cfg::third_order(prof.pll_trk_bn, trk.pll_k1, trk.pll_k2, trk.pll_k3);
    trk.timing.delay = 8;  // loop delay of the timing unit
    trk.timing.set_bandwidth(prof.tim_bn, prof.nominal_esn0_db);
    trk.run(win, res.index, res.freq, res.phase, total, known_re, known_im, qpsk_from, uw_at,
            uw_re);
    $display("model: burst %0d timing rate %.3e samples per symbol (truth %.3e)", b.burst_id,
             trk.timing.rate, 2.0e-6 * real'(b.rate_error_ppm));
    void'(trk.snr_known(known_re, known_im, prof.preamble_len / 2, prof.preamble_len));
    e.model_snr_db = 10.0 * $log10(trk.signal_amp * trk.signal_amp / trk.noise_var);
    e.model_slips = trk.slips;
    b.pre_esn0_db =
        realized_esn0(b, n0, skip, truth_index, prof.preamble_len / 2, prof.preamble_len);
    $display("model: burst %0d preamble SNR %.2f dB, sent %.2f dB over the same symbols",
             b.burst_id, e.model_snr_db, b.pre_esn0_db);

    // Header, bit-exact decision on the model's soft symbols
    foreach (header[i]) header[i] = 0.0;
    for (int r = 0; r < 4; r++)
    for (int i = 0; i < 32; i++) header[i] += trk.sym_re[prof.preamble_len+32*r+i];
    index = bdg_rm_header::decode(header, metric);
    e.model_header = index;

    // LLRs with the demapper's gain per M2M4 block and the bit-exact decoder
    scale = real'(prof.llr_scale) / 16.0;
    if (b.code.qpsk) scale /= $sqrt(2.0);
    gain = 4.0 * bdg_dsp::abs_real(trk.signal_amp) / trk.noise_var * scale;
    at   = prof.preamble_len + HEADER_SYMBOLS;
    for (int c = 0; c < b.code.codewords; c++) begin
      at += 64;
      for (int s = 0; s < b.code.payload_symbols(); s++) payload_at.push_back(at + s);
      at += b.code.payload_symbols();
    end
    trk.payload_gains(payload_at, 1 << ((prof.m2m4_log2 < 7) ? 7 : prof.m2m4_log2), gain, scale,
                      gains);
    show_gains("model", b.burst_id, gains);

    e.model_parity_ok.delete();
    e.model_crc_computed.delete();
    e.model_crc_received.delete();
    bdg_spec_rules::truncated_flags(e.erase_from, prof.preamble_len, b.code.codewords,
                                    b.code.payload_symbols(), e.model_truncated);
    at = prof.preamble_len + HEADER_SYMBOLS;
    for (int c = 0; c < b.code.codewords; c++) begin
      at += 64;
      llr = new[b.code.tx_bits()];
      for (int s = 0; s < b.code.payload_symbols(); s++) begin
        gain = gains[c*b.code.payload_symbols()+s];
        if (b.code.qpsk) begin
          llr[2*s]   = trk.llr6(trk.sym_re[at+s], gain);
          llr[2*s+1] = trk.llr6(trk.sym_im[at+s], gain);
        end else llr[s] = trk.llr6(trk.sym_re[at+s], gain);
      end
      if (e.erase_from >= 0)
        for (int s = 0; s < b.code.payload_symbols(); s++)
        if (at + s >= e.erase_from)
          for (int j = 0; j < b.code.bits_per_symbol(); j++) llr[b.code.bits_per_symbol()*s+j] = 0;
      at += b.code.payload_symbols();
      b.code.decode_air(llr, e.iter_cap, 12, randomized, iterations, parity_ok);
      errors = 0;
      foreach (randomized[n]) errors += (randomized[n] != b.frames[c].randomized[n]);
      e.model_parity_ok.push_back(parity_ok);
      e.model_iterations.push_back(iterations);
      e.model_crc_ok.push_back(model_crc_ok(b.code, randomized));
      model_crc_fields(e, b.code, randomized);
      $display("model: burst %0d codeword %0d parity %0d after %0d iterations, %0d bit errors",
               b.burst_id, c, parity_ok, iterations, errors);
    end
  endfunction

  // Spread of the LLR gain over a burst's payload
  function void show_gains(string who, int burst_id, real gains[]);
    real low;
    real high;
    if (gains.size() == 0) return;
    low  = gains[0];
    high = gains[0];
    foreach (gains[i]) begin
      if (gains[i] < low) low = gains[i];
      if (gains[i] > high) high = gains[i];
    end
    $display(
        "%s: burst %0d LLR gain %.4f from the preamble, %.4f to %.4f over the payload, %.4f at its end",
        who, burst_id, gains[0], low, high, gains[gains.size()-1]);
  endfunction

  // -------------------------------------------------------------------------
  // Waiting and the end of a test
  // -------------------------------------------------------------------------

  task automatic wait_records(int status_count, longint unsigned max_clocks);
    longint unsigned waited;
    waited = 0;
    while (sb.status_seen < status_count && waited < max_clocks) begin
      bus.wait_clocks(host.poll_clocks);
      waited += host.poll_clocks;
      host.poll();
    end
    sb.check(
        sb.status_seen == status_count, $sformatf(
        "%0d status records after %0d clocks, expected %0d", sb.status_seen, waited, status_count));
  endtask

  task automatic finish();
    sb.check(memory.protocol_errors == 0, $sformatf(
             "%0d AXI protocol errors", memory.protocol_errors));
    sb.check(sb.pending_frames.size() == 0, $sformatf(
             "%0d frame records without a status record", sb.pending_frames.size()));
    sb.check(sb.outstanding() == 0, $sformatf("%0d bursts without a status record", sb.outstanding()
             ));
    sb.check(iq.samples_refused == 0, $sformatf(
             "%0d input samples refused outside reset", iq.samples_refused));
    $display("model: front-end clamps +I -I +Q -Q over every run: %s",
             bdg_fe_model::total_report());
    if (sb.errors == 0 && bus.errors == 0) $display("TEST PASSED checks=%0d", sb.checks);
    else begin
      $error("%0d scoreboard errors, %0d register errors", sb.errors, bus.errors);
      $display("TEST FAILED");
    end
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------

  task automatic run_test(string name);
    start();
    case (name)
      "top_smoke": test_smoke();
      "top_main_path": test_main_path(2, 0);
      "top_touching_windows": test_main_path(2, 1);
      "top_empty_entry": test_empty_entry();
      "top_noise_only": test_noise_only();
      "top_host_stall": test_host_stall();
      "top_rx_reset": test_rx_reset();
      "top_dma_error": test_main_path(2, 0, 1);
      "top_ring_wrap": test_ring_wrap();
      "top_page_switch": test_page_switch();
      "top_cap_min_guard": test_cap_min_guard();
      "top_gaps_overrun": test_gaps_overrun();
      "top_throughput": test_throughput();
      "top_throughput_cap": test_throughput_cap();
      "top_acq_bin_edge": test_acq_bin_edge();
      "top_acq_search_limit": test_acq_search_limit();
      "top_rst_mid_traffic": test_rst_mid_traffic();
      "top_rx_reset_mid_traffic": test_rx_reset_mid_traffic();
      "top_rx_reset_decoding": test_rx_reset_decoding();
      "top_dma_reset_mid_traffic": test_dma_reset_mid_traffic();
      "top_dma_reset_rewrite": test_dma_reset_rewrite();
      "top_dma_reset_random": test_dma_reset_random();
      "top_rx_reset_record_held": test_rx_reset_record_held();
      "top_rx_reset_random": test_rx_reset_random();
      "top_random": test_random();
      "top_long_burst": test_long_burst();
      "top_burst_1e6_symbols": test_burst_1e6_symbols();
      "top_status_slip", "top_status_win_cut": test_status_corner(name);
      "top_pm": test_pm();
      "top_pm_window_rule": test_pm_window_rule();
      "top_truncated_psk": test_truncated_psk();
      "top_truncated_pm": test_truncated_pm();
      "top_cmb": test_cmb();
      "top_psk_ratio": test_psk_ratio();
      "top_win_cut_samples", "top_win_cut_queue_full", "top_entry_start_below_lead":
      test_window_cut(name);
      "top_pps_backlog", "top_pps_zero_lead", "top_rst_restart_lead": test_pps_restart(name);
      "top_win_cut_random": test_win_cut_random();
      "top_fe_saturation": test_fe_saturation();
      "top_fe_agc_floor", "top_fe_agc_restart": test_fe_agc(name);
      "top_tim_midpoint_three": test_tim_midpoint_three();
      default: $fatal(1, "unknown test %s", name);
    endcase
    finish();
  endtask

  // Reset values, register access, a missed entry and a configuration error end to end
  task automatic test_smoke();
    bit [31:0] data;
    bit [31:0] time1;
    bit [31:0] time2;
    bit [1:0] resp;
    bdg_expect e;

    expect_reg(REG_ID, 32'hFFFF_FFFF, BDG_ID_VALUE, "ID");
    expect_reg(REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL");
    expect_reg(REG_STATUS, 32'hFFFF_FFFF, 32'h0, "STATUS");
    expect_reg(REG_IRQ_STATUS, 32'h3FF, 32'h0, "IRQ_STATUS");
    expect_reg(REG_PRE_POLY, 32'hFFFF_FFFF, 32'h00B400, "PRE_POLY");
    expect_reg(REG_PRE_SEED, 32'hFFFF_FFFF, 32'h000001, "PRE_SEED");
    expect_reg(REG_UW_LO, 32'hFFFF_FFFF, 32'h2728_95B0, "UW_LO");
    expect_reg(REG_UW_HI, 32'hFFFF_FFFF, 32'h0347_76C7, "UW_HI");
    expect_reg(REG_DERAND_POLY, 32'hFFFF_FFFF, 32'hA300_0000, "DERAND_POLY");
    expect_reg(REG_DERAND_SEED, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "DERAND_SEED");
    expect_reg(REG_DEC_CTRL, 32'hFFFF_FFFF, 32'h0000_0C19, "DEC_CTRL");
    expect_reg(REG_SCHED_PROD, 32'hFFFF_FFFF, 32'h0, "SCHED_PROD");
    expect_reg(REG_SCHED_CONS, 32'hFFFF_FFFF, 32'h0, "SCHED_CONS");
    expect_reg(REG_FR_HEAD, 32'hFFFF_FFFF, 32'h0, "FR_HEAD");
    expect_reg(REG_ST_HEAD, 32'hFFFF_FFFF, 32'h0, "ST_HEAD");
    expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'h0, "CNT_STATUS");

    // Unmapped address answers SLVERR with data 0
    bus.read_resp(16'h0070, data, resp);
    sb.check(resp == AXI_RESP_SLVERR && data == 0, $sformatf(
             "read of unmapped 0070: response %0d data %08h, expected SLVERR and 0", resp, data));
    bus.write_resp(16'h0070, 32'h1234_5678, resp);
    sb.check(resp == AXI_RESP_SLVERR, $sformatf(
             "write of unmapped 0070: response %0d, expected SLVERR", resp));

    // Read-write register and byte strobes left to the unit tests
    bus.write(REG_IRQ_ENABLE, 32'h0000_02A5);
    expect_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h0000_02A5, "IRQ_ENABLE");

    // Time counter runs with the clock
    bus.read(REG_TIME_LO, time1);
    data = iq_vif.time_now[31:0];
    sb.check(time1 <= data && time1 + 8 >= data, $sformatf(
             "TIME_LO %0d, counter model %0d", time1, data));
    bus.read(REG_TIME_LO, time2);
    sb.check(time2 > time1, $sformatf("TIME_LO did not advance: %0d then %0d", time1, time2));
    expect_reg(REG_TIME_HI, 32'hFFFF_FFFF, 32'h0, "TIME_HI");

    reference_profile();
    setup_common();
    regs.write_profile(0, prof);

    // Entry 0: start already passed, so missed. Entry 1: unwritten profile 1, config error.
    for (int i = 0; i < 2; i++) begin
      e = new();
      e.burst_id = i;
      e.entry = i;
      e.profile = i;
      e.win_time = 64'd100 + i;
      e.missed = (i == 0);
      e.config_err = (i == 1);
      regs.write_entry(i, e.win_time, 1000, 0.0, 0.0, air.clocks_per_sample, i);
      sb.add(e);
    end
    bus.write(REG_SCHED_PROD, 32'd2);

    // A producer index more than 16 ahead is refused
    bus.write_resp(REG_SCHED_PROD, 32'd20, resp);
    sb.check(resp == AXI_RESP_SLVERR, $sformatf(
             "SCHED_PROD write of 20: response %0d, expected SLVERR", resp));
    bus.write(REG_IRQ_ENABLE, 32'h0000_0001);
    sb.check(iq_vif.irq == 1'b0, "irq high with no status bit set");
    enable();
    wait_records(2, 200_000);

    expect_reg(REG_SCHED_CONS, 32'h1F, 32'd2, "SCHED_CONS");
    expect_reg(REG_CNT_MISSED, 32'hFFFF_FFFF, 32'd1, "CNT_MISSED");
    expect_reg(REG_CNT_OPENED, 32'hFFFF_FFFF, 32'd0, "CNT_OPENED");
    expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'd2, "CNT_STATUS");
    expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'd0, "CNT_FRAMES");
    expect_reg(REG_FR_HEAD, 32'hFFFF_FFFF, 32'd0, "FR_HEAD");
    expect_reg(REG_ST_HEAD, 32'hFFFF_FFFF, 32'd128, "ST_HEAD");
    expect_reg(REG_PAGE0_INFLIGHT, 32'hFFFF, 32'd0, "PAGE0_INFLIGHT");
    expect_reg(REG_IRQ_STATUS, 32'h3FF,
               (32'd1 << IRQ_STATUS_REC) | (32'd1 << IRQ_MISSED) | (32'd1 << IRQ_SCHED_EMPTY),
               "IRQ_STATUS");

    // Interrupt: enabled status bit drives irq, and W1C clears it
    bus.wait_clocks(4);
    sb.check(iq_vif.irq == 1'b1, "irq low with STATUS_REC set and enabled");
    bus.write(REG_IRQ_STATUS, 32'h3FF);
    bus.wait_clocks(4);
    sb.check(iq_vif.irq == 1'b0, "irq still high after IRQ_STATUS was cleared");
    expect_reg(REG_IRQ_STATUS, 32'h3FF, 32'h0, "IRQ_STATUS after clear");
    check_pps();
  endtask

  // Armed PPS load: the counter reads PPS_LOAD in the clock after the edge that samples pps
  // high, PPS_LAST takes the old count of that clock, arm clears and IRQ PPS is set
  task automatic check_pps();
    longint unsigned t_edge;
    bit [63:0] last;
    bit [63:0] now;
    bit [31:0] data;
    bus.write(REG_PPS_LOAD_LO, 32'h0000_0000);
    bus.write(REG_PPS_LOAD_HI, 32'h0000_0001);
    bus.write(REG_PPS_CTRL, 32'h1);
    @(posedge iq_vif.clk);
    iq_vif.pps <= 1'b1;
    @(posedge iq_vif.clk);
    t_edge = iq_vif.time_now + 1;
    repeat (4) @(posedge iq_vif.clk);
    iq_vif.pps <= 1'b0;
    bus.wait_clocks(10);
    bus.read64(REG_PPS_LAST_LO, last);
    sb.check(last == t_edge, $sformatf(
             "PPS_LAST %0d, expected the count %0d of the clock after the edge", last, t_edge));
    bus.read(REG_TIME_LO, data);
    now[31:0] = data;
    bus.read(REG_TIME_HI, data);
    now[63:32] = data;
    sb.check(
        now >= 64'h1_0000_0000 + (iq_vif.time_now - t_edge) - 16 &&
             now <= 64'h1_0000_0000 + (iq_vif.time_now - t_edge),
        $sformatf(
        "time %0h after the PPS load, expected about %0h",
        now,
        64'h1_0000_0000 + (iq_vif.time_now - t_edge)
        ));
    expect_reg(REG_PPS_CTRL, 32'h1, 32'h0, "PPS_CTRL after the load");
    bus.read(REG_IRQ_STATUS, data);
    sb.check(data[IRQ_PPS], "IRQ_STATUS.PPS not set after a PPS edge");
  endtask

  // Back-to-back bursts through every unit at the reference mode. Bursts and the model's
  // predictions are made first, on a fixed time line, so the model runs even if the block hangs.
  task automatic test_main_path(int bursts, bit touching, bit dma_error = 0);
    bdg_burst b[$];
    bdg_expect e;
    longint unsigned s;
    longint unsigned n;
    longint unsigned first_start;
    int value;
    bit model_only;
    bit [31:0] data;

    reference_profile();
    if ($value$plusargs("bursts=%d", value)) bursts = value;
    model_only = $test$plusargs("model_only");
    codes.push_back(shipped_code(0, 1, 2));
    gen.add_code(codes[0], 5);

    iq.start(1000.0);
    iq.jitter_max = 2;
    memory.aw_ready_pct = 70;
    memory.w_ready_pct = 80;
    memory.b_latency_max = 12;
    first_start = 40_000;
    s = first_start;
    for (int i = 0; i < bursts; i++) begin
      b.push_back(new_burst(600, 1));
      n = window_clocks(b[i]);
      plan(b[i], s, n, 0, e);

      // A start before the previous window's end cuts it, group delay early. The status flag
      // shows the cut only if it came before the burst's END left the ring, so either value
      // is right there; the interrupt bit is checked instead.
      if (touching && i < bursts - 1) e.win_cut_any = 1;
      iq.add_burst(b[i]);
      predict(e);
      sb.add(e);
      $display("%s", b[i].sprint());
      check_model(e);
      s += n + (touching ? 0 : 64'(int'(256.0 * air.clocks_per_symbol())));
    end
    if (model_only) return;

    setup_common();
    regs.write_profile(0, prof);
    load_code(codes[0], 0, 5);
    bus.write(REG_DEC_CTRL, 32'h0000_0C19);
    foreach (b[i])
      regs.write_entry(b[i].entry, b[i].win_start, b[i].win_length, b[i].predicted_freq,
                       b[i].predicted_rate, air.clocks_per_sample, 0);
    sb.check(iq_vif.time_now + 2000 < first_start, $sformatf(
             "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, first_start));
    commit_schedule();
    enable();
    if (dma_error) recover_dma_error(1, s);
    wait_records(bursts, s - iq_vif.time_now + 400_000);
    expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(sb.frames_seen), "CNT_FRAMES");
    expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(bursts), "CNT_STATUS");
    expect_reg(REG_CNT_OPENED, 32'hFFFF_FFFF, 32'(bursts), "CNT_OPENED");
    expect_reg(REG_CNT_DETECTED, 32'hFFFF_FFFF, 32'(bursts), "CNT_DETECTED");
    if (touching) begin
      bus.read(REG_IRQ_STATUS, data);
      sb.check(data[IRQ_WIN_CUT], "IRQ_STATUS.WIN_CUT not set by windows that touch");
    end

  endtask

  // The second AXI burst (the first burst's second frame record) answers SLVERR; the DMA must
  // halt, report it, and after a DMA reset write every record exactly once
  task automatic recover_dma_error(int error_burst, longint unsigned deadline);
    bit [31:0] data;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    memory.error_bursts.push_back(error_burst);
    data = 0;
    while (!data[8] && iq_vif.time_now < deadline + 400_000) begin
      bus.wait_clocks(500);
      host.poll();
      bus.read(REG_DMA_ERR, data);
    end
    sb.check(data[8], "DMA not halted after the SLVERR response");
    if (!data[8]) return;
    sb.check(data[1:0] == AXI_RESP_SLVERR && data[4] == 1'b0, $sformatf(
             "DMA_ERR %08h, expected SLVERR on the frame ring", data));
    bus.read(REG_DMA_ERR_ADDR_LO, addr_lo);
    bus.read(REG_DMA_ERR_ADDR_HI, addr_hi);
    sb.check({addr_hi[7:0], addr_lo} == memory.burst_addr[error_burst], $sformatf(
             "DMA_ERR_ADDR %0h, the failing burst was at %0h",
             {
               addr_hi[7:0], addr_lo
             },
             memory.burst_addr[error_burst]
             ));
    bus.read(REG_IRQ_STATUS, data);
    sb.check(data[IRQ_DMA_ERROR], "IRQ_STATUS.DMA_ERROR not set after the bus error");
    host.poll();
    sb.check(sb.frames_seen == error_burst, $sformatf(
             "%0d frame records seen while halted, expected the %0d before the error",
             sb.frames_seen,
             error_burst
             ));
    memory.error_bursts.delete();
    bus.write(REG_CTRL, 32'h0000_0203);
    bus.wait_clocks(200);
    bus.read(REG_IRQ_STATUS, data);
    sb.check(data[IRQ_DMA_RESET_DONE], "IRQ_STATUS.DMA_RESET_DONE not set after the DMA reset");
  endtask

  // The model must recover what the generator sent before its predictions are used
  function void check_model(bdg_expect e, bit need_decode = 1);
    sb.check(e.model_detect, $sformatf("model: burst %0d not detected", e.burst_id));
    sb.check(bdg_dsp::abs_real(e.model_index - e.truth_index) <= 0.5, $sformatf(
             "model: burst %0d index %.2f, truth %.2f", e.burst_id, e.model_index, e.truth_index));
    sb.check(
        e.model_header == e.burst.modcod_index, $sformatf(
        "model: burst %0d header %0d, sent %0d", e.burst_id, e.model_header, e.burst.modcod_index));
    sb.check(bdg_dsp::abs_real(e.model_snr_db - e.burst.pre_esn0_db) <= 1.5, $sformatf(
             "model: burst %0d preamble SNR %.2f dB, sent %.2f dB (%.2f dB over the estimate's symbols)",
             e.burst_id,
             e.model_snr_db,
             e.burst.esn0_db,
             e.burst.pre_esn0_db
             ));
    if (need_decode)
      foreach (e.model_parity_ok[c])
      sb.check(e.model_parity_ok[c], $sformatf(
               "model: burst %0d codeword %0d not decoded", e.burst_id, c));
  endfunction

  // Shared set-up of the directed tests: reference profile, code at index 5 of page 0
  task automatic directed_setup();
    reference_profile();
    codes.push_back(shipped_code(0, 1, 2));
    gen.add_code(codes[0], 5);
    iq.start(1000.0);
  endtask

  task automatic directed_program(bdg_burst b[$]);
    setup_common();
    regs.write_profile(0, prof);
    load_code(codes[0], 0, 5);
    foreach (b[i])
      if (b[i] != null)
        regs.write_entry(b[i].entry, b[i].win_start, b[i].win_length, b[i].predicted_freq,
                         b[i].predicted_rate, air.clocks_per_sample, 0);
  endtask

  // A header naming an empty modcod entry, then a normal burst
  task automatic test_empty_entry();
    bdg_burst b[$];
    bdg_expect e;
    bdg_tb_code empty;
    longint unsigned s;
    longint unsigned n;
    directed_setup();

    // Index 9 is never written, so its valid bit stays clear from reset
    empty = shipped_code(0, 1, 2);
    gen.add_code(empty, 9);
    s = 40_000;
    for (int i = 0; i < 2; i++) begin
      b.push_back(new_burst(600, 1));
      if (i == 0) begin
        b[0].code_pick = 1;
        gen.build(b[0]);
      end
      n = window_clocks(b[i]);
      plan(b[i], s, n, 0, e);
      iq.add_burst(b[i]);
      predict(e);
      if (i == 0) begin
        e.expect_frames = 0;
        e.empty_entry   = 1;
        e.check_modcod  = 1;
      end
      sb.add(e);
      check_model(e);
      s += n + 64'(int'(256.0 * air.clocks_per_symbol()));
    end
    directed_program(b);
    commit_schedule();
    enable();
    wait_records(2, s + 400_000 - iq_vif.time_now);
  endtask

  // A window with noise alone, then a normal burst
  task automatic test_noise_only();
    bdg_burst b[$];
    bdg_expect e;
    bdg_expect quiet;
    longint unsigned s;
    longint unsigned n;
    directed_setup();
    s = 40_000;
    b.push_back(new_burst(600, 1));
    n = window_clocks(b[0]);

    // The first window gets no burst: plan it, then keep it off the air
    plan(b[0], s, n, 0, quiet);
    predict_noise(quiet);
    quiet.expect_frames = 0;
    quiet.no_detect = 1;
    quiet.burst = null;
    sb.add(quiet);
    s += n + 64'(int'(256.0 * air.clocks_per_symbol()));
    b.push_back(new_burst(600, 1));
    plan(b[1], s, n, 0, e);
    iq.add_burst(b[1]);
    predict(e);
    sb.add(e);
    check_model(e);
    directed_program(b);
    commit_schedule();
    enable();
    wait_records(2, s + n + 400_000 - iq_vif.time_now);
  endtask

  // Model search over a window of noise alone: the test expects no detection
  function void predict_noise(bdg_expect e);
    bdg_fe_model fe;
    bdg_acq_model acq;
    bdg_acq_result res;
    bdg_cvec x;
    bdg_cvec y;
    longint n0;
    n0 = iq.first_sample_at(real'(e.win_time));
    x  = new();
    iq.samples(n0, int'(e.burst.win_length / air.clocks_per_sample), x);
    fe = new();
    fe.set_profile(prof);
    y = new();
    fe.run(x, 0.0, 0.0, y);
    acq = new();
    acq.preamble_len = prof.preamble_len;
    acq.seg_len = prof.seg_len;
    acq.fft_size = prof.fft_size();
    acq.win_sym = prof.win_sym;
    acq.bin_limit = prof.bin_limit;
    acq.alpha = prof.alpha_ratio;
    acq.set_preamble(air.pre_poly, air.pre_seed);
    res = new();
    acq.search(y, res);
    sb.check(!res.detect, $sformatf(
             "model: noise-only window of burst %0d detected (peak %.3g)", e.burst_id, res.peak));
  endfunction

  // The host memory refuses every write for longer than a burst and its guard, then recovers
  task automatic test_host_stall();
    bdg_burst b[$];
    bdg_expect e;
    longint unsigned s;
    longint unsigned n;
    longint unsigned release_at;
    directed_setup();
    s = 40_000;
    for (int i = 0; i < 4; i++) begin
      b.push_back(new_burst(600, 1));
      n = window_clocks(b[i]);
      plan(b[i], s, n, 0, e);
      iq.add_burst(b[i]);
      predict(e);
      sb.add(e);
      check_model(e);
      s += n + 64'(int'(256.0 * air.clocks_per_symbol()));
    end
    directed_program(b);
    memory.enabled = 0;
    commit_schedule();
    enable();

    // Release once the third window is being written
    release_at = b[2].win_start + b[2].win_length / 2;
    while (iq_vif.time_now < release_at) begin
      bus.wait_clocks(1000);
      host.poll();
    end
    expect_reg(REG_ST_HEAD, 32'hFFFF_FFFF, 32'h0, "ST_HEAD while stalled");
    sb.check(sb.status_seen == 0, $sformatf(
             "%0d status records while the host refused writes", sb.status_seen));
    memory.enabled = 1;
    wait_records(4, s + 600_000 - iq_vif.time_now);
  endtask

  // Receive reset while a burst is being captured, then a burst right after the reset
  task automatic test_rx_reset();
    bdg_burst b[$];
    bdg_expect e;
    bdg_expect dropped;
    bdg_expect lost[$];
    longint unsigned s;
    longint unsigned n;
    longint unsigned reset_at;
    bit [31:0] data;
    int refused;
    directed_setup();
    s = 40_000;
    b.push_back(new_burst(600, 1));
    n = window_clocks(b[0]);
    plan(b[0], s, n, 0, dropped);
    iq.add_burst(b[0]);
    predict(dropped);
    check_model(dropped);

    // The reset comes once the first burst is off the air and in the chain; the second entry
    // starts about 40 clocks after the reset ends, and burst ids restart at 0
    reset_at = s + n - 100;
    b.push_back(new_burst(600, 1));
    burst_count = 0;
    plan(b[1], reset_at + 60, n, 0, e);
    iq.add_burst(b[1]);
    predict(e);
    check_model(e);
    directed_program(b);
    commit_schedule();
    enable();
    while (iq_vif.time_now + 20 < reset_at) bus.wait_clocks(10);
    refused = iq.samples_refused;
    bus.write(REG_CTRL, 32'h0000_0103);
    lost.push_back(dropped);
    sb.receive_reset(lost);
    sb.add(e);
    wait_records(1, b[1].win_start + n + 400_000 - iq_vif.time_now);
    sb.check(iq.samples_refused - refused <= 2 * RX_RESET_CYCLES, $sformatf(
             "%0d input samples refused around the receive reset", iq.samples_refused - refused));
    iq.samples_refused = refused;
    $display("receive reset: %0d frame records of the dropped burst reached the host",
             sb.dropped_frames_seen);
    expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'd1, "CNT_DROPPED");
    bus.read(REG_IRQ_STATUS, data);
    sb.check(data[IRQ_RX_RESET_DONE], "IRQ_STATUS.RX_RESET_DONE not set after the receive reset");
  endtask

  // Bursts whose windows are stored across the end of the capture ring. The ring size comes
  // from +ring_samples, and the test runs on a reduced ring, because filling the full ring
  // takes about 40 bursts.
  task automatic test_ring_wrap();
    bdg_burst b[$];
    bdg_expect e;
    longint unsigned s;
    longint unsigned n;
    int ring;
    int bursts;
    real stored;
    real position;
    bit straddles;
    directed_setup();
    if (!$value$plusargs("ring_samples=%d", ring)) ring = 131072;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 3;
    s = 40_000;
    position = 0.0;
    straddles = 0;
    for (int i = 0; i < bursts; i++) begin
      b.push_back(new_burst(600, 1));
      n = window_clocks(b[i]);
      plan(b[i], s, n, 0, e);
      iq.add_burst(b[i]);
      predict(e);
      sb.add(e);
      check_model(e);

      // A window is stored up to its burst's last symbol and starts on a new RAM word
      stored = e.model_index + 2.0 * real'(b[i].total_symbols());
      $display("ring: burst %0d stored at about %0.0f to %0.0f of %0d samples", i, position,
               position + stored, ring);
      for (int lap = 1; lap <= 4; lap++)
      if (position + 200.0 < real'(lap * ring) && position + stored - 200.0 > real'(lap * ring))
        straddles = 1;
      position += 4.0 * $ceil(stored / 4.0);
      s += n + 64'(int'(256.0 * air.clocks_per_symbol()));
    end
    sb.check(straddles, $sformatf("no window is planned across the end of a %0d-sample ring", ring
             ));
    directed_program(b);
    commit_schedule();
    enable();
    wait_records(bursts, s + 400_000 - iq_vif.time_now);
    sb.plan_cover.capture_wrap(straddles);
  endtask

  // Page switch with page 0 bursts still in the chain. The header index 5 names a QPSK
  // two-codeword entry on page 0 and a BPSK one-codeword entry on page 1, so a burst decoded
  // with the wrong page cannot pass.
  task automatic test_page_switch();
    bdg_burst b[$];
    bdg_expect e;
    bdg_tb_code other;
    bdg_modcod_t blank;
    longint unsigned s;
    longint unsigned n;
    longint unsigned deadline;
    bit [31:0] data;
    directed_setup();
    other = shipped_code(0, 0, 1);
    gen.add_code(other, 5);
    s = 40_000;
    for (int i = 0; i < 3; i++) begin
      b.push_back(new_burst(600, 1));
      b[i].code_pick = (i == 2);
      gen.build(b[i]);
      n = window_clocks(b[i]);
      plan(b[i], s, n, 0, e);
      e.page = (i == 2);
      iq.add_burst(b[i]);
      predict(e);
      sb.add(e);
      check_model(e);
      s += n + 64'(int'(256.0 * air.clocks_per_symbol()));
    end
    directed_program(b);
    regs.write_modcod(1, 5, other.entry());
    commit_schedule();
    enable(0);

    // Switch once the second window is open, well before the third is
    while (iq_vif.time_now < b[1].win_start + 64'(prof.group_delay()) + 200) bus.wait_clocks(50);
    enable(1);
    sb.check(
        iq_vif.time_now + 100 < b[2].win_start + 64'(prof.group_delay()), $sformatf(
        "page switch at %0d, too close to the third window at %0d", iq_vif.time_now, b[2].win_start
        ));
    bus.read(REG_PAGE0_INFLIGHT, data);
    sb.check(data[15:0] != 0, "PAGE0_INFLIGHT is 0 with the second burst in the chain");

    // Page 0 is free once its count drains, and rewriting it then touches no burst
    deadline = b[2].win_start + n + 400_000;
    do begin
      bus.wait_clocks(500);
      host.poll();
      bus.read(REG_PAGE0_INFLIGHT, data);
    end while (data[15:0] != 0 && iq_vif.time_now < deadline);
    sb.check(data[15:0] == 0, $sformatf("PAGE0_INFLIGHT still %0d", data[15:0]));
    blank = '0;
    regs.write_modcod(0, 5, blank);
    wait_records(3, deadline - iq_vif.time_now);
    expect_reg(REG_PAGE1_INFLIGHT, 32'hFFFF, 32'd0, "PAGE1_INFLIGHT");
  endtask

  // Windows that touch, so bursts are as close as the schedule allows, with the decoder capped
  // at one iteration so frames end on the cap with parity failed
  task automatic test_cap_min_guard();
    bdg_burst b[$];
    bdg_expect e;
    longint unsigned s;
    longint unsigned n;
    int failing;
    bit [31:0] data;
    directed_setup();
    s = 40_000;
    failing = 0;
    for (int i = 0; i < 3; i++) begin
      b.push_back(new_burst(600, 1));
      n = window_clocks(b[i]);
      plan(b[i], s, n, 0, e);
      e.iter_cap = 1;
      if (i < 2) e.win_cut_any = 1;
      iq.add_burst(b[i]);
      predict(e);
      sb.add(e);
      check_model(e, 0);
      foreach (e.model_parity_ok[c]) failing += !e.model_parity_ok[c];
      s += n;
    end
    sb.check(failing > 0,
             "model: every codeword passes parity in one iteration, the cap is never hit");
    directed_program(b);
    bus.write(REG_DEC_CTRL, 32'h0000_0C01);
    commit_schedule();
    enable();
    wait_records(3, s + 400_000 - iq_vif.time_now);
    bus.read(REG_IRQ_STATUS, data);
    sb.check(data[IRQ_WIN_CUT], "IRQ_STATUS.WIN_CUT not set by windows that touch");
  endtask

  // Input valid gaps in the payload of the first bursts, then host memory that accepts nothing
  // until the chain backs up into the capture ring and a window overruns. Which later bursts
  // overrun depends on the chain's buffering, so their records are checked for consistency
  // only, and the totals against the counters.
  task automatic test_gaps_overrun();
    bdg_burst b[$];
    bdg_expect e;
    longint unsigned s;
    longint unsigned n;
    longint at;
    int bursts;
    int gap;
    bit [31:0] data;
    directed_setup();
    iq.jitter_max = 2;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 10;
    s = 40_000;
    for (int i = 0; i < bursts; i++) begin
      b.push_back(new_burst(600, 1));
      n = window_clocks(b[i]);
      plan(b[i], s, n, 0, e);
      iq.add_burst(b[i]);
      if (i < 2) begin
        for (int g = 0; g < 3; g++) begin
          at = iq.first_sample_at(b[i].arrival_time + real'(prof.preamble_len + HEADER_SYMBOLS +
                                                            100 + 300 * g) * air.clocks_per_symbol()
              );
          gap = rng.range(40, 400);
          iq.add_gap(at, gap);
          $display("input gap of %0d clocks before sample %0d", gap, at);
        end
        predict(e);
        check_model(e);
      end else begin
        e.any_outcome = 1;
        e.burst = null;
      end
      sb.add(e);
      s += n + 64'(int'(256.0 * air.clocks_per_symbol()));
    end
    directed_program(b);
    memory.enabled = 0;
    commit_schedule();
    enable();
    while (iq_vif.time_now < s) bus.wait_clocks(1000);
    memory.enabled = 1;
    wait_records(bursts, 600_000);
    sb.check(sb.overrun_records > 0, "no status record reports an overrun");
    bus.read(REG_CNT_OVERRUN, data);
    sb.check(longint'(data) == sb.dropped_samples, $sformatf(
             "CNT_OVERRUN %0d, the status records dropped %0d samples", data, sb.dropped_samples));
    bus.read(REG_IRQ_STATUS, data);
    sb.check(data[IRQ_OVERRUN] == (sb.overrun_records > 0),
             "IRQ_STATUS.OVERRUN does not follow the overrun");
    $display("overrun: %0d records with overrun, %0d samples dropped", sb.overrun_records,
             sb.dropped_samples);
  endtask

  // One burst of many codewords at the reference mode, by default 40 codewords of r12_k1024 in
  // QPSK (43,904 symbols), with a symbol-rate error of at most 2 ppm.
  task automatic test_long_burst();
    bdg_burst b[$];
    bdg_expect e;
    longint unsigned s;
    longint unsigned n;
    longint unsigned first_start;
    int codewords;
    int shipped;
    int esn0;

    reference_profile();
    if (!$value$plusargs("codewords=%d", codewords)) codewords = 40;
    if (!$value$plusargs("code=%d", shipped)) shipped = 0;
    if (!$value$plusargs("esn0_centi_db=%d", esn0)) esn0 = 600;
    codes.push_back(shipped_code(shipped, 1, codewords));
    gen.add_code(codes[0], 7);
    codes[0].describe();

    iq.start(1000.0);
    iq.jitter_max = 2;
    memory.aw_ready_pct = 70;
    memory.w_ready_pct = 80;
    memory.b_latency_max = 12;
    first_start = 40_000;
    s = first_start;
    b.push_back(new_burst(esn0, 1, 2));
    n = window_clocks(b[0]);
    plan(b[0], s, n, 0, e);
    iq.add_burst(b[0]);
    predict(e);
    sb.add(e);
    $display("%s", b[0].sprint());
    $display("long burst: %0d codewords, %0d symbols, window of %0d clocks", codewords,
             b[0].total_symbols(), n);
    check_model(e);

    setup_common();
    regs.write_profile(0, prof);
    load_code(codes[0], 0, 7);
    bus.write(REG_DEC_CTRL, 32'h0000_0C19);
    regs.write_entry(b[0].entry, b[0].win_start, b[0].win_length, b[0].predicted_freq,
                     b[0].predicted_rate, air.clocks_per_sample, 0);
    sb.check(iq_vif.time_now + 2000 < first_start, $sformatf(
             "set-up ran to time %0d, past the window at %0d", iq_vif.time_now, first_start));
    commit_schedule();
    enable();
    wait_records(1, s + n - iq_vif.time_now + 400_000);
    $display("long burst: status record read at clock %0d, %0d clocks after the window's end",
             iq_vif.time_now, longint'(iq_vif.time_now) - longint'(s + n));
    sb.check(sb.frames_seen == codewords, $sformatf(
             "%0d frame records, expected %0d", sb.frames_seen, codewords));
    expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(codewords), "CNT_FRAMES");
    expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'd1, "CNT_STATUS");
    expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'd0, "CNT_CRC_FAIL");
    expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'd0, "CNT_PARITY_FAIL");
    expect_reg(REG_CNT_OVERRUN, 32'hFFFF_FFFF, 32'd0, "CNT_OVERRUN");
  endtask

  `include "bdg_top_throughput.svh"
  `include "bdg_top_throughput_cap.svh"
  `include "bdg_top_acq_corners.svh"
  `include "bdg_top_resets.svh"
  `include "bdg_top_dma_resets.svh"
  `include "bdg_top_dma_reset_random.svh"
  `include "bdg_top_rx_reset_random.svh"
  `include "bdg_top_random.svh"
  `include "bdg_top_long.svh"
  `include "bdg_top_status_corners.svh"
  `include "bdg_top_pm.svh"
  `include "bdg_top_profile_checks.svh"
  `include "bdg_top_cmb.svh"
  `include "bdg_top_ratio.svh"
  `include "bdg_top_window_cut.svh"
  `include "bdg_top_pps_restart.svh"
  `include "bdg_top_window_cut_random.svh"
  `include "bdg_top_fe_saturation.svh"
  `include "bdg_top_fe_agc.svh"
  `include "bdg_top_tim_midpoint.svh"

endclass
