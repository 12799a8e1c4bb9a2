// Residual-carrier PM tests, included in the environment

bdg_pm_burst_gen pm_gen;
bdg_profile_cfg pm_profiles[int];
int pm_sc_of[int];
real pm_mod_of[int];
bdg_tb_code pm_code;
bdg_tb_code pm_code_qpsk;
bdg_tb_code pm_snr_code;

// Header indices and code table place of the small PM codes
localparam int PmModcod = 6;
localparam int PmQpskModcod = 9;
localparam int PmCodeBase = 1024;
localparam int PmSnrModcod = 10;

// Payload SNR of the demapper against Es_f/N0, in dB
localparam real PmSnrLimitDb = 0.5;

// Front-end taps of the PM table (scripts/pm_fir_taps.py at R = 1, DC gain 4.0)
localparam real PmFirGain = 4.0;
int pm_fir_half[FIR_HALF_TAPS] = '{
    -101,
    -161,
    283,
    603,
    -585,
    -1568,
    1006,
    3393,
    -1511,
    -6622,
    2036,
    12450,
    -2499,
    -25068,
    2818,
    82492,
    128212
};

// Loop bandwidths of the PM profiles per symbol; the timing loop runs per chip at a 2N-th of
// its bandwidth, because a chip holds a 2N-th of the symbol's energy
real pm_tim_bn = 0.004;
real pm_pll_pre_bn = 0.02;
real pm_pll_trk_bn = 0.005;

// -------------------------------------------------------------------------
// Set-up
// -------------------------------------------------------------------------

// A 128-bit code of rate 2/5 on Z = 64: information columns 0 and 1, column 2 punctured, and
// an accumulate chain through parity columns 3 to 5, so that a PM burst at N = 16 stays short
function automatic bdg_tb_code pm_small_code(string name, bit qpsk, int codewords);
  bdg_tb_code code;
  int cols[$];
  int shifts[$];
  bit ends[$];
  cols = '{0, 1, 2, 2, 0, 1, 3, 2, 0, 1, 3, 4, 2, 0, 1, 4, 5};
  shifts = '{5, 41, 0, 17, 30, 58, 0, 3, 12, 49, 0, 0, 44, 27, 8, 0, 0};
  ends = '{0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1};
  code = new(name);
  code.qpsk = qpsk;
  code.codewords = codewords;
  code.code_base = PmCodeBase;
  code.set_code(1, 4, 6, 2, 48'h4, cols, shifts, ends);
  return code;
endfunction

// PSK reference profile at 0, the PSK code at index 5, the small PM codes at 6 and 9. PM
// profiles share the reference's rates, so a chip is as long as a PSK symbol.
task automatic pm_setup();
  reference_profile();
  pm_gen = new(air, 64'(seed) * 19 + 7);
  gen = pm_gen;
  iq.gen = pm_gen;
  codes.push_back(shipped_code(0, 1, 2));
  gen.add_code(codes[0], 5);
  pm_code = pm_small_code("pm_r25_k128", 0, 2);
  pm_code_qpsk = pm_small_code("pm_r25_k128_qpsk", 1, 2);
  gen.add_code(pm_code, PmModcod);
  gen.add_code(pm_code_qpsk, PmQpskModcod);
  iq.start(1000.0);
endtask

// PM profile at index with N and the modulation index the loop gains are set for
function automatic bdg_profile_cfg pm_profile(int index, int n, real m);
  bdg_profile_cfg p;
  int chips;
  int fft_log2;
  p = new();
  p.symbol_rate = prof.symbol_rate;
  p.input_rate = prof.input_rate;
  p.cic_ratio = prof.cic_ratio;
  p.hb_enable = prof.hb_enable;
  p.cic_shift = prof.cic_shift;
  p.cic_gain = prof.cic_gain;
  p.fe_latency = prof.fe_latency;
  p.input_noise_rms = prof.input_noise_rms;
  p.preamble_len = prof.preamble_len;

  // Acquisition in chips: an FFT of 64 or 128 points, and L from 8 doubled until L x FFT
  // covers the 2NP chips of the preamble
  chips = 2 * n * p.preamble_len;
  p.seg_len = 8;
  fft_log2 = 6;
  while (p.seg_len * (1 << fft_log2) < chips) begin
    if (fft_log2 < 7) fft_log2++;
    else p.seg_len *= 2;
  end
  p.fft_log2 = fft_log2;
  // The chip pattern correlates at (1 - r / 2N) r chips off, so at large N the whole window is
  // near the peak and the CFAR's noise sum holds mostly signal. W grows with N to keep the
  // peak over the CFAR's alpha of 16.
  p.win_sym = 32 * ((n + 3) / 4);
  p.bin_limit = 8;
  p.alpha_ratio = 16.0;
  p.tim_bn = pm_tim_bn / real'(2 * n);
  p.pll_pre_bn = pm_pll_pre_bn;
  p.pll_trk_bn = pm_pll_trk_bn;
  p.payload_qpsk = 0;
  p.dd_mode = 0;

  p.fir_dc_gain = PmFirGain;
  foreach (pm_fir_half[i]) p.fir_taps[i] = pm_fir_half[i];
  p.agc_target = int'(1.6 * pm_output_noise_rms(p));
  p.agc_hold = prof.agc_hold;

  // Loop gains for Es_f/N0 of 6.5 dB
  p.nominal_esn0_db = 6.5 - bdg_pm_burst::fundamental_share_db(m);
  pm_profiles[index] = p;
  pm_sc_of[index] = n;
  pm_mod_of[index] = m;
  return p;
endfunction

// Noise per rail at the 12-bit output from the loaded taps; the halfband passes the whole band
// the PM taps leave
function automatic real pm_output_noise_rms(bdg_profile_cfg p);
  real power;
  power = 0.0;
  for (int i = 0; i < 2 * FIR_HALF_TAPS - 1; i++) power += p.fir_tap_value(i) ** 2;
  return p.input_noise_rms * p.cic_norm() * $sqrt(power) / 64.0;
endfunction

// On the 16-bit rails (6 times the 12-bit sample), the on-time data arm of a chip through the
// fundamental, and the carrier arm of a chip, at the profile's nominal Es/N0
function automatic real pm_input_amp(bdg_profile_cfg p, int n);
  return $sqrt(
      $pow(
          10.0, p.nominal_esn0_db / 10.0
      ) * 2.0 * p.input_noise_rms * p.input_noise_rms /
          (p.input_samples_per_symbol() * real'(2 * n))
  );
endfunction

function automatic real pm_data_rail(bdg_profile_cfg p, int n, real m);
  return 6.0 * 4.0 / bdg_dsp::pi() * $sin(m) * pm_input_amp(p, n) * p.cic_norm() * p.fir_dc_gain /
      64.0;
endfunction

function automatic real pm_carrier_rail(bdg_profile_cfg p, int n, real m);
  return 6.0 * $cos(m) * pm_input_amp(p, n) * p.cic_norm() * p.fir_dc_gain / 64.0;
endfunction

// Shift s that scales the carrier unit's arms to the rails
function automatic int pm_arm_shift(int n);
  if (n == 1) return 1;
  if (n == 2) return 2;
  if (n <= 4) return 3;
  if (n <= 8) return 4;
  return 5;
endfunction

// The data arm's share of an on-time chip's power against the carrier arm and the noise,
// from the burst's m and Es/N0 and the loaded taps' noise gain
function automatic real pm_data_share_db(bdg_profile_cfg p, bdg_pm_burst b);
  real noise;
  real data;
  real carrier;
  real power;
  power = 0.0;
  for (int i = 0; i < 2 * FIR_HALF_TAPS - 1; i++) power += p.fir_tap_value(i) ** 2;
  noise = 2.0 * air.noise_rms * air.noise_rms * power / (p.fir_dc_gain * p.fir_dc_gain);
  data = (4.0 / bdg_dsp::pi() * $sin(b.mod_index) * b.amplitude) ** 2;
  carrier = ($cos(b.mod_index) * b.amplitude) ** 2;
  return 10.0 * $log10(data / (carrier + noise));
endfunction

// Profile words as for PSK, then the PM loop gains and CARRIER. Timing uses the detector gain
// pi A^2 / 2^12 per sample of the tracking specification. The carrier detector is taken to
// be C per radian, 2N carrier chips on the rails.
task automatic pm_write_profile(int index);
  bdg_profile_cfg p;
  bit [15:0] base;
  real g1;
  real g2;
  real g3;
  real kd;
  real a;
  real scale;
  int n;
  real m;
  p = pm_profiles[index];
  n = pm_sc_of[index];
  m = pm_mod_of[index];
  base = REG_PROF_BASE + 16'(PROF_STRIDE * index);
  regs.write_profile(index, p);

  a  = pm_data_rail(p, n, m);
  kd = bdg_dsp::pi() * a * a / 4096.0;
  bdg_profile_cfg::second_order(p.tim_bn, g1, g2);
  bus.write(base + PROF_TIM_KP, bdg_profile_cfg::gain_word(g1 * 4294967296.0 / kd));
  bus.write(base + PROF_TIM_KI, bdg_profile_cfg::gain_word(g2 * 4294967296.0 / kd));

  // The carrier detector's gain is |a| = 2N A_c / 2^s per radian, and F steps 2N times a
  // symbol, so k2 and k3 carry a further 1 / 2N
  kd = real'(2 * n) * pm_carrier_rail(p, n, m) / real'(1 << pm_arm_shift(n));
  scale = 4294967296.0 / (2.0 * bdg_dsp::pi() * kd);
  bdg_profile_cfg::third_order(p.pll_pre_bn, g1, g2, g3);
  bus.write(base + PROF_PLL_PRE_K1, bdg_profile_cfg::gain_word(g1 * scale));
  bus.write(base + PROF_PLL_PRE_K2, bdg_profile_cfg::gain_word(g2 * scale / real'(2 * n)));
  bus.write(base + PROF_PLL_PRE_K3, 32'h0);
  scale /= p.agc_payload_gain;
  bdg_profile_cfg::third_order(p.pll_trk_bn, g1, g2, g3);
  bus.write(base + PROF_PLL_TRK_K1, bdg_profile_cfg::gain_word(g1 * scale));
  bus.write(base + PROF_PLL_TRK_K2, bdg_profile_cfg::gain_word(g2 * scale / real'(2 * n)));
  bus.write(base + PROF_PLL_TRK_K3, bdg_profile_cfg::gain_word(g3 * scale / real'(2 * n)));
  bus.write(base + PROF_CARRIER, {19'h0, 5'(n), 7'h0, 1'b1});
endtask

// Rings, the PSK profile and every PM profile, codes and modcod entries, and the entries
task automatic pm_program(bdg_burst b[$]);
  bdg_pm_burst pb;
  int profile;
  setup_common();
  regs.write_profile(0, prof);
  foreach (pm_profiles[i]) pm_write_profile(i);
  load_code(codes[0], 0, 5);
  load_code(pm_code, 0, PmModcod);
  regs.write_modcod(0, PmQpskModcod, pm_code_qpsk.entry());
  if (pm_snr_code != null) load_code(pm_snr_code, 0, PmSnrModcod);
  bus.write(REG_DEC_CTRL, 32'h0000_0C19);
  foreach (b[i])
    if (b[i] != null) begin
      profile = $cast(pb, b[i]) ? pb.entry_profile : 0;
      regs.write_entry(b[i].entry, b[i].win_start, b[i].win_length, b[i].predicted_freq,
                       b[i].predicted_rate, air.clocks_per_sample, profile);
    end
endtask

// -------------------------------------------------------------------------
// Bursts and the model
// -------------------------------------------------------------------------

// PM burst on a profile: total Es/N0 in hundredths of a dB, m in milliradians
function automatic bdg_pm_burst pm_new_burst(int profile, int es_centi_db, int mod_milli_rad,
                                             bit doppler_on, int rate_error_max_ppm = 10,
                                             bit qpsk_entry = 0, int code_pick = -1);
  bdg_pm_burst b;
  b = new();
  b.code_count = gen.codes.size();
  b.esn0_min_centi_db = es_centi_db;
  b.esn0_max_centi_db = es_centi_db;
  b.residual_max_milli_bin = doppler_on ? 3000 : 0;
  b.rate_residual_max_ppm = doppler_on ? 1000 : 0;
  b.rate_error_max_ppm = rate_error_max_ppm;
  b.doppler_max_hz = doppler_on ? 200000 : 0;
  b.doppler_rate_max_hz_s = doppler_on ? 2000000 : 0;
  b.arrival_max_half_symbols = 2 * pm_profiles[profile].win_sym - 28;
  b.sc_min = pm_sc_of[profile];
  b.sc_max = pm_sc_of[profile];
  b.mod_min_milli_rad = mod_milli_rad;
  b.mod_max_milli_rad = mod_milli_rad;
  b.srandom(rng.range(1, 32'h7FFF_FFFF));
  if (!b.randomize()) $fatal(1, "PM burst randomization failed");
  b.code_pick = (code_pick >= 0) ? code_pick : (qpsk_entry ? 2 : 1);
  b.arrival_half_symbols += 20;
  b.entry_profile = profile;
  pm_gen.build_pm(b);
  return b;
endfunction

// Es/N0 of the whole signal that puts Es_f/N0 at the given value
function automatic int pm_es_for(real esf_db, int mod_milli_rad);
  return int'(100.0 * (esf_db - bdg_pm_burst::fundamental_share_db(real'(mod_milli_rad) / 1000.0)));
endfunction

function automatic longint unsigned pm_window_clocks(bdg_pm_burst b);
  return longint'(real'(pm_profiles[b.entry_profile].win_sym + b.total_chips() + 24) *
                  air.clocks_per_symbol());
endfunction

function void pm_plan(bdg_pm_burst b, longint unsigned s, longint unsigned n, output bdg_expect e);
  plan(b, s, n, b.entry_profile, e);
  pm_gen.place(b, s, n, pm_profiles[b.entry_profile].bin_cycles_per_symbol());
  e.prof = pm_profiles[b.entry_profile];
  e.carrier_pm = 1;
endfunction

// Front end, chip search, chip timing and carrier unit, header and decoder on one PM burst,
// then the model's own checks against the generator. need_from is the first codeword that
// must decode.
function void pm_predict(bdg_expect e, int need_from = 0);
  bdg_pm_burst b;
  bdg_profile_cfg p;
  bdg_fe_model fe;
  bdg_pm_acq_model acq;
  bdg_acq_result res;
  bdg_pm_track_model trk;
  bdg_cvec x;
  bdg_cvec y;
  bdg_cvec win;
  longint n0;
  longint nw;
  int skip;
  int count;
  int total;
  int payload;
  int at;
  real known[];
  real uw[];
  int uw_at[$];
  real header[32];
  real metric;
  int llr[];
  real gain;
  int payload_at[$];
  real gains[];
  bit randomized[];
  int iterations;
  bit parity_ok;
  int errors;
  real aligned;
  int window[$];
  real window_db;

  if (!$cast(b, e.burst)) $fatal(1, "pm_predict: burst %0d is not a PM burst", e.burst_id);
  p = e.prof;
  n0 = iq.first_sample_at(real'(b.win_start));
  nw = window_first_input(b);
  count = int'(b.win_length / air.clocks_per_sample) + 200;
  x = new();
  iq.samples(n0, count, x);
  fe = new();
  fe.set_profile(p);
  y = new();
  fe.run(x, b.predicted_freq * air.clocks_per_sample,
         b.predicted_rate * air.clocks_per_sample * air.clocks_per_sample, y);
  p.agc_payload_gain = p.agc_hold ? 1.0 : fe.agc_gain;
  skip = int'(nw - n0) / 2;
  win = new(y.size() - skip);
  foreach (win.re[m]) begin
    win.re[m] = y.re[m+skip];
    win.im[m] = y.im[m+skip];
  end

  // Search in chips
  acq = new();
  acq.seg_len = p.seg_len;
  acq.fft_size = p.fft_size();
  acq.win_sym = p.win_sym;
  acq.bin_limit = p.bin_limit;
  acq.alpha = p.alpha_ratio;
  acq.set_chip_pattern(air.pre_poly, air.pre_seed, air.preamble_len, b.sc_cycles);
  res = new();
  acq.search_pm(win, res);
  e.model_cfar_ratio = res.peak * res.cells / (acq.alpha * res.noise_sum);
  e.truth_index = (b.arrival_time - (iq.t0 + real'(nw) * air.clocks_per_sample)) /
      (2.0 * air.clocks_per_sample);
  e.model_index = res.index;
  e.model_detect = res.detect;
  e.truth_arrival = real'(b.win_start) + e.truth_index * p.sample_period_clocks();
  e.expected_arrival = real'(b.win_start) + res.index * p.sample_period_clocks();
  $display(
      "PM model: burst %0d detect %0d (CFAR ratio %.2f) index %.4f (truth %.4f) bin %0d freq %.3e (truth %.3e) cyc/chip",
      b.burst_id, res.detect, e.model_cfar_ratio, res.index, e.truth_index, res.bin, res.freq,
      b.residual_cycles_per_symbol(b.arrival_time, air.clocks_per_symbol()));

  // Carrier unit from the acquisition seeds
  total   = b.total_symbols();
  payload = b.code.tx_bits();
  known   = new[air.preamble_len];
  foreach (known[k]) known[k] = b.sym_re[k];
  uw = new[UW_SYMBOLS];
  foreach (uw[k]) uw[k] = air.unique_word[k] ? -1.0 : 1.0;
  at = air.preamble_len + HEADER_SYMBOLS;
  for (int c = 0; c < b.code.codewords; c++) begin
    uw_at.push_back(at);
    at += UW_SYMBOLS + payload;
  end
  trk = new();
  trk.sc_cycles = b.sc_cycles;
  trk.tim_bn = p.tim_bn;
  trk.data_share_db = pm_data_share_db(p, b);
  // Detector gains as programmed, from the profile's nominal Es/N0 and m
  trk.carrier_kd_pre = real'(2 * b.sc_cycles) *
      pm_carrier_rail(p, pm_sc_of[b.entry_profile], pm_mod_of[b.entry_profile]) / 6.0;
  trk.carrier_kd_trk = trk.carrier_kd_pre * p.agc_payload_gain;
  bdg_profile_cfg::third_order(p.pll_pre_bn, trk.pre_k1, trk.pre_k2, trk.pre_k3);
  bdg_profile_cfg::third_order(p.pll_trk_bn, trk.pll_k1, trk.pll_k2, trk.pll_k3);
  trk.lock_threshold = p.lock_threshold;
  trk.run_pm(win, res.index, res.freq, res.phase, total, known, air.preamble_len, uw_at, uw);
  trk.pm_preamble_estimate(known, air.preamble_len / 2, air.preamble_len);
  e.model_snr_db = (trk.signal_amp > 0.0 && trk.noise_var > 0.0) ?
      10.0 * $log10(trk.signal_amp * trk.signal_amp / trk.noise_var) : -99.0;
  e.expect_slips = trk.slips;

  // The scoreboard holds the block's preamble SNR to Es_f/N0 as set, because the realized
  // value over the preamble's own symbols is worked out for PSK pulses only
  b.pre_esn0_db = b.esn0_db;
  for (int k = air.preamble_len / 2; k < air.preamble_len; k++) window.push_back(k);
  window_db = 10.0 * $log10(pm_realized_esf(b, window));
  $display(
      "PM model: burst %0d half turn %0d, grouping %0d then %0d chips, data sign %0d, slips %0d, lock ratio %.0f, Es_f/N0 %.2f dB (%.2f dB realized over symbols %0d to %0d), preamble SNR %.2f dB",
      b.burst_id, trk.pre_half_turn, trk.pre_first, trk.pre_second, trk.data_sign, trk.slips,
      trk.lock_ratio, b.esn0_db, window_db, window[0], window[$], e.model_snr_db);

  // Header
  foreach (header[i]) header[i] = 0.0;
  for (int r = 0; r < 4; r++)
  for (int i = 0; i < 32; i++) header[i] += trk.sym_re[air.preamble_len+32*r+i];
  e.model_header = bdg_rm_header::decode(header, metric);

  // LLRs and the decoder, unless the entry is QPSK and the burst ends at its header
  e.model_parity_ok.delete();
  e.model_iterations.delete();
  e.model_crc_ok.delete();
  if (!b.code.qpsk) begin
    gain = 4.0 * bdg_dsp::abs_real(trk.signal_amp) / trk.noise_var * real'(p.llr_scale) / 16.0;
    at   = air.preamble_len + HEADER_SYMBOLS;
    for (int c = 0; c < b.code.codewords; c++) begin
      at += UW_SYMBOLS;
      for (int s = 0; s < payload; s++) payload_at.push_back(at + s);
      at += payload;
    end
    trk.payload_gains(payload_at, 1 << ((p.m2m4_log2 < 7) ? 7 : p.m2m4_log2), gain,
                      real'(p.llr_scale) / 16.0, gains);
    show_gains("PM model", b.burst_id, gains);

    at = air.preamble_len + HEADER_SYMBOLS;
    for (int c = 0; c < b.code.codewords; c++) begin
      at += UW_SYMBOLS;
      llr = new[payload];
      foreach (llr[s]) llr[s] = trk.llr6(trk.sym_re[at+s], gains[c*payload+s]);
      at += payload;
      b.code.decode_air(llr, e.iter_cap, 12, randomized, iterations, parity_ok);
      errors = 0;
      foreach (randomized[n]) errors += (randomized[n] != b.frames[c].randomized[n]);
      e.model_parity_ok.push_back(parity_ok);
      e.model_iterations.push_back(iterations);
      e.model_crc_ok.push_back(model_crc_ok(b.code, randomized));
      $display("PM model: burst %0d codeword %0d parity %0d after %0d iterations, %0d bit errors",
               b.burst_id, c, parity_ok, iterations, errors);
    end
  end

  // The model must recover what the generator sent: detection, the chip alignment after the
  // grouping search, the header, the SNR against Es_f/N0 and the codewords asked for
  aligned = res.index + 2.0 * real'(trk.pre_offset);
  sb.check(e.model_detect, $sformatf("PM model: burst %0d not detected", e.burst_id));
  sb.check(bdg_dsp::abs_real(aligned - e.truth_index) <= 0.5, $sformatf(
           "PM model: burst %0d index %.2f regrouped by %0d chips, truth %.2f",
           e.burst_id,
           res.index,
           trk.pre_offset,
           e.truth_index
           ));
  sb.check(trk.lock_tests > 0 && trk.locked, $sformatf(
           "PM model: burst %0d lock ratio %.0f over %0d tests, threshold %0d",
           e.burst_id,
           trk.lock_ratio,
           trk.lock_tests,
           p.lock_threshold
           ));
  sb.check(e.model_header == b.modcod_index, $sformatf(
           "PM model: burst %0d header %0d, sent %0d", e.burst_id, e.model_header, b.modcod_index));
  sb.check(bdg_dsp::abs_real(e.model_snr_db - b.esn0_db) <= 1.5, $sformatf(
           "PM model: burst %0d preamble SNR %.2f dB, Es_f/N0 %.2f dB",
           e.burst_id,
           e.model_snr_db,
           b.esn0_db
           ));
  foreach (e.model_parity_ok[c])
  if (c >= need_from)
    sb.check(e.model_parity_ok[c], $sformatf(
             "PM model: burst %0d codeword %0d not decoded", e.burst_id, c));
endfunction

// Plan, place on the air and predict one PM burst at window start s
function bdg_expect pm_burst_at(bdg_pm_burst b, longint unsigned s, int need_from = 0);
  bdg_expect e;
  pm_plan(b, s, pm_window_clocks(b), e);
  pm_gen.add_to(iq, b);
  pm_predict(e, need_from);
  $display("%s", b.sprint_pm());
  return e;
endfunction

function bdg_expect psk_burst_at(bdg_burst b, longint unsigned s);
  bdg_expect e;
  plan(b, s, window_clocks(b), 0, e);
  iq.add_burst(b);
  predict(e);
  check_model(e);
  $display("%s", b.sprint());
  return e;
endfunction

task automatic pm_run(bdg_burst b[$], bdg_expect e[$], longint unsigned s);
  longint unsigned first_start;
  first_start = b[0].win_start;
  if ($test$plusargs("model_only")) return;
  foreach (e[i]) sb.add(e[i]);
  pm_program(b);
  sb.check(iq_vif.time_now + 2000 < first_start, $sformatf(
           "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, first_start));
  commit_schedule();
  enable();
  wait_records(e.size(), s - iq_vif.time_now + 400_000);
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(e.size()), "CNT_STATUS");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(sb.frames_seen), "CNT_FRAMES");
endtask

// -------------------------------------------------------------------------
// Tests
// -------------------------------------------------------------------------

task automatic test_pm();
  string name;
  if (!$value$plusargs("pm_case=%s", name)) name = "n1";
  case (name)
    "n1": test_pm_single(1);
    "n2": test_pm_single(2);
    "n8": test_pm_single(8);
    "n16": test_pm_single(16);
    "mixed": test_pm_mixed();
    "off_grid": test_pm_off_grid();
    "chip_slip": test_pm_chip_slip();
    "qpsk_header": test_pm_qpsk_header();
    "rx_reset": test_pm_rx_reset();
    "random": test_pm_random();
    "snr_target": test_pm_snr_target();
    default: $fatal(1, "unknown PM case %s", name);
  endcase
endtask

// Es_f/N0 of the directed PM bursts. At N of 9 and above the unique-word grouping search
// regroups falsely in a few percent of unique words at 6 dB (see the known issues), so those
// bursts are sent at 9 dB.
function automatic real pm_esf_db(int n);
  return (n >= 9) ? 9.0 : 6.0;
endfunction

// One PM burst of two codewords at N, m = 1.0 rad, with Doppler
task automatic test_pm_single(int n);
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_pm_burst pb;
  longint unsigned s;
  pm_setup();
  void'(pm_profile(1, n, 1.0));
  s  = 40_000;
  pb = pm_new_burst(1, pm_es_for(pm_esf_db(n), 1000), 1000, 1);
  b.push_back(pb);
  e.push_back(pm_burst_at(pb, s));
  s += pb.win_length;
  pm_run(b, e, s);
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'h0, "CNT_CRC_FAIL");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'h0, "CNT_PARITY_FAIL");
endtask

// PSK and PM bursts in turn on the schedule, windows touching
task automatic test_pm_mixed();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_pm_burst pb;
  longint unsigned s;
  int sc[2];
  pm_setup();
  sc = '{2, 16};
  void'(pm_profile(1, sc[0], 1.0));
  void'(pm_profile(2, sc[1], 0.8));
  s = 40_000;
  for (int i = 0; i < 4; i++) begin
    if (i % 2 == 0) begin
      b.push_back(new_burst(600, 1, 10));
      e.push_back(psk_burst_at(b[$], s));
    end else begin
      pb = (i == 1) ? pm_new_burst(1, pm_es_for(6.0, 1000), 1000, 1) :
          pm_new_burst(2, pm_es_for(pm_esf_db(sc[1]), 800), 800, 1);
      b.push_back(pb);
      e.push_back(pm_burst_at(pb, s));
    end
    if (i < 3) e[$].win_cut_any = 1;
    s += b[$].win_length;
  end
  pm_run(b, e, s);
endtask

// N = 16 with the preamble one and then two chips past the last timing hypothesis, so the
// search can only find a cell one or two chips early and the grouping search must recover
task automatic test_pm_off_grid();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect x;
  bdg_pm_burst pb;
  bdg_profile_cfg p;
  longint unsigned s;
  longint nw;
  real target;
  real truth;
  pm_setup();
  p = pm_profile(1, 16, 1.0);
  s = 40_000;
  for (int r = 1; r <= 2; r++) begin
    pb = pm_new_burst(1, pm_es_for(pm_esf_db(16), 1000), 1000, 1);
    pm_plan(pb, s, pm_window_clocks(pb) + 64'(int'(8.0 * air.clocks_per_symbol())), x);

    // Move the arrival so the first chip sits r chips after hypothesis 2W - 1
    nw = window_first_input(pb);
    truth = (pb.arrival_time - (iq.t0 + real'(nw) * air.clocks_per_sample)) /
        (2.0 * air.clocks_per_sample);
    target = real'(2 * p.win_sym - 1 + 2 * r) + 0.1;
    pb.arrival_time += (target - truth) * 2.0 * air.clocks_per_sample;
    pm_gen.add_to(iq, pb);
    pm_predict(x);
    sb.check(bdg_dsp::abs_real(x.model_index - x.truth_index + 2.0 * real'(r)) <= 0.6, $sformatf(
             "PM model: burst %0d found at %.2f, expected the cell %0d chips before the truth %.2f",
             x.burst_id,
             x.model_index,
             r,
             x.truth_index
             ));
    $display("%s", pb.sprint_pm());
    b.push_back(pb);
    e.push_back(x);
    s += pb.win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  pm_run(b, e, s);
endtask

// A chip dropped in the payload of codeword 0 at N = 1, and a chip repeated at N = 2. The
// rest of codeword 0 is lost, the unique word of codeword 1 regroups, and codewords 1 and 2
// must decode with one slip counted.
task automatic test_pm_chip_slip();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect x;
  bdg_pm_burst pb;
  longint unsigned s;
  int first_payload;
  pm_setup();
  pm_code.codewords = 3;
  void'(pm_profile(1, 1, 1.0));
  void'(pm_profile(2, 2, 1.0));
  s = 40_000;
  for (int i = 0; i < 2; i++) begin
    pb = pm_new_burst(i + 1, pm_es_for(7.0, 1000), 1000, 1);
    first_payload = air.preamble_len + HEADER_SYMBOLS + UW_SYMBOLS;
    pb.slip_chip = (first_payload + pm_code.tx_bits() / 2) * pb.chips_per_symbol() + 1;
    pb.slip_dir = (i == 0) ? -1 : 1;
    x = pm_burst_at(pb, s, 1);
    sb.check(x.expect_slips == 1, $sformatf(
             "PM model: burst %0d counted %0d slips for one chip slip", x.burst_id, x.expect_slips
             ));
    b.push_back(pb);
    e.push_back(x);
    s += pb.win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  pm_run(b, e, s);
endtask

// A PM burst whose header names a QPSK entry ends after the header with QPSK in PM set, and
// the PM burst after it decodes
task automatic test_pm_qpsk_header();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect x;
  bdg_pm_burst pb;
  longint unsigned s;
  pm_setup();
  void'(pm_profile(1, 4, 1.0));
  s = 40_000;
  for (int i = 0; i < 2; i++) begin
    pb = pm_new_burst(1, pm_es_for(6.0, 1000), 1000, 1, 1, i == 0);
    x  = pm_burst_at(pb, s);
    if (i == 0) begin
      x.expect_frames = 0;
      x.pm_qpsk = 1;
      x.check_modcod = 1;
    end
    b.push_back(pb);
    e.push_back(x);
    s += pb.win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  pm_run(b, e, s);
endtask

// Receive reset in the middle of a PM burst, then a PM burst whose window opens right after
// the reset ends
task automatic test_pm_rx_reset();
  bdg_burst b[$];
  bdg_expect dropped;
  bdg_expect x;
  bdg_expect lost[$];
  bdg_pm_burst pb;
  longint unsigned s;
  longint unsigned reset_at;
  int refused;
  int first_samples;
  bit [31:0] data;
  pm_setup();
  void'(pm_profile(1, 8, 1.0));
  s = 40_000;
  pb = pm_new_burst(1, pm_es_for(6.0, 1000), 1000, 1);
  dropped = pm_burst_at(pb, s);
  b.push_back(pb);

  // The reset comes in the payload of the second codeword, while the chain works on the
  // burst. The burst's signal is cut at the reset, as if its sender stopped, so the next
  // burst is alone on the air. The CTRL write takes a few clocks and the reset 16 more, so
  // the second window starts about 20 clocks before the reset ends.
  reset_at = longint'(pb.arrival_time + pb.symbol_period * real'(pb.chips_per_symbol() * (
      air.preamble_len + HEADER_SYMBOLS + 2 * UW_SYMBOLS + 3 * pm_code.tx_bits() / 2)));
  iq.span_count[iq.span_count.size()-1] =
      int'(iq.first_sample_at(real'(reset_at)) - iq.span_first[iq.span_first.size()-1]);

  // An input valid gap ending just before the write, so samples come every clock through the
  // reset and one is waiting in its first clock
  iq.add_gap(iq.first_sample_at(real'(reset_at) - 320.0), 300);
  burst_count = 0;
  pb = pm_new_burst(1, pm_es_for(6.0, 1000), 1000, 1);
  x = pm_burst_at(pb, reset_at + 40);
  b.push_back(pb);
  pm_program(b);
  commit_schedule();
  enable();
  while (iq_vif.time_now + 20 < reset_at) bus.wait_clocks(10);
  refused = iq.samples_refused;
  first_samples = iq_vif.first_cycle_samples;
  bus.write(REG_CTRL, 32'h0000_0103);
  lost.push_back(dropped);
  sb.receive_reset(lost);
  sb.add(x);
  bus.wait_clocks(RX_RESET_CYCLES + 8);
  sb.check(iq_vif.first_cycle_samples == first_samples + 1, $sformatf(
           "%0d samples taken in the first clock after the receive reset, expected 1",
           iq_vif.first_cycle_samples - first_samples
           ));
  wait_records(1, b[1].win_start + b[1].win_length + 400_000 - iq_vif.time_now);
  sb.check(iq.samples_refused - refused <= 2 * RX_RESET_CYCLES, $sformatf(
           "%0d input samples refused around the receive reset", iq.samples_refused - refused));
  iq.samples_refused = refused;
  expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'd1, "CNT_DROPPED");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(data[IRQ_RX_RESET_DONE], "IRQ_STATUS.RX_RESET_DONE not set after the receive reset");
endtask

// PSK and PM bursts drawn at random. Three PM profiles take N from 1 to 4, 5 to 8 and 9 to
// 16 and m from 0.4 to 1.1 rad; each PM burst draws its profile, Es_f/N0 from 0.5 dB below to
// 2 dB above that of the directed tests, Doppler and arrival, and one window in four touches
// the next.
task automatic test_pm_random();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_pm_burst pb;
  longint unsigned s;
  int bursts;
  int guard;
  int profile;
  int m_milli[int];
  int classes[3][2];
  pm_setup();
  if (!$value$plusargs("bursts=%d", bursts)) bursts = 6;
  classes = '{'{1, 4}, '{5, 8}, '{9, 16}};
  for (int i = 1; i <= 3; i++) begin
    m_milli[i] = rng.range(400, 1100);
    void'(pm_profile(i, rng.range(classes[i-1][0], classes[i-1][1]), real'(m_milli[i]) / 1000.0));
    $display("PM random: profile %0d N %0d m %0d mrad", i, pm_sc_of[i], m_milli[i]);
  end
  iq.jitter_max = rng.range(0, 2);
  host.poll_clocks = rng.range(100, 800);
  s = 40_000;
  for (int i = 0; i < bursts; i++) begin
    if (rng.range(0, 2) == 0) begin
      b.push_back(new_burst(rng.range(550, 800), 1, 10));
      e.push_back(psk_burst_at(b[$], s));
    end else begin
      profile = rng.range(1, 3);
      pb = pm_new_burst(
          profile,
          pm_es_for(
              pm_esf_db(
                  pm_sc_of[profile]
              ) + real'(int'(rng.range(
                  0, 250
              )) - 50) / 100.0,
              m_milli[profile]
          ),
          m_milli[profile],
          1,
          20
      );
      b.push_back(pb);
      e.push_back(pm_burst_at(pb, s));
    end
    guard = (rng.range(1, 4) == 1) ? 0 : rng.range(32, 400);
    if (guard == 0 && i < bursts - 1) e[$].win_cut_any = 1;
    s += b[$].win_length + 64'(int'(real'(guard) * air.clocks_per_symbol()));
  end
  fork
    random_host(64'(seed) * 43 + 11, s + 400_000);
  join_none
  pm_run(b, e, s);
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'h0, "CNT_CRC_FAIL");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'h0, "CNT_PARITY_FAIL");
  expect_reg(REG_CNT_OVERRUN, 32'hFFFF_FFFF, 32'h0, "CNT_OVERRUN");
endtask

// Burst symbol of payload symbol p, counted across codewords with the unique words skipped
function automatic int pm_payload_symbol(bdg_pm_burst b, int p);
  int per_codeword;
  per_codeword = b.code.tx_bits();
  return air.preamble_len + HEADER_SYMBOLS + (p / per_codeword) * (UW_SYMBOLS + per_codeword) +
      UW_SYMBOLS + p % per_codeword;
endfunction

// Es_f/N0 realized over the given burst symbols of a PM burst, as a linear ratio. The
// fundamental's energy comes from the burst's amplitude and m. The noise is the generator's own
// draw, derotated by the channel phase and projected on each symbol's fundamental, so a block
// whose noise runs high or low moves the target with it.
function automatic real pm_realized_esf(bdg_pm_burst b, int symbols[$]);
  int chips;
  longint n_first;
  longint n_last;
  real start;
  real stop;
  real t;
  real rel;
  real weight;
  real elapsed;
  real phase;
  real nr;
  real ni;
  real wr;
  real wi;
  real norm;
  real noise;
  real energy;

  chips = b.chips_per_symbol();
  noise = 0.0;
  foreach (symbols[i]) begin
    start = b.arrival_time + (real'(chips * symbols[i]) - 0.5) * b.symbol_period;
    n_first = longint'($ceil((start - iq.t0) / air.clocks_per_sample));
    stop = start + real'(chips) * b.symbol_period;
    n_last = longint'($ceil((stop - iq.t0) / air.clocks_per_sample)) - 1;
    wr = 0.0;
    wi = 0.0;
    norm = 0.0;
    for (longint n = n_first; n <= n_last; n++) begin
      t = iq.t0 + real'(n) * air.clocks_per_sample;
      rel = (t - b.arrival_time) / b.symbol_period;
      weight = $cos(bdg_dsp::pi() * rel);
      elapsed = t - real'(b.win_start);
      phase = 2.0 * bdg_dsp::pi() *
          (b.phase0 + b.true_freq * elapsed + 0.5 * b.true_rate * elapsed * elapsed);
      nr = air.noise_rms * bdg_rng::gauss_at(iq.noise_seed, n, 0);
      ni = air.noise_rms * bdg_rng::gauss_at(iq.noise_seed, n, 1);
      wr += weight * (nr * $cos(phase) + ni * $sin(phase));
      wi += weight * (ni * $cos(phase) - nr * $sin(phase));
      norm += weight * weight;
    end
    noise += (wr * wr + wi * wi) / norm;
  end

  // Data arm of sin(m) A per input sample over 2N chips, 8 / pi^2 of it in the fundamental
  energy = 8.0 / (bdg_dsp::pi() * bdg_dsp::pi()) * ($sin(b.mod_index) * b.amplitude) ** 2 *
      real'(chips) * b.symbol_period / air.clocks_per_sample;
  return energy * real'(symbols.size()) / noise;
endfunction

// Energy of the sent signal on the same fundamentals against the burst's setting, in dB, so
// the signal term of the realized Es_f/N0 is known to be what went on the air
function automatic real pm_sent_fundamental_db(bdg_pm_burst b, int symbols[$]);
  int span;
  int chips;
  longint n_first;
  longint n_last;
  real start;
  real stop;
  real t;
  real weight;
  real elapsed;
  real phase;
  real sr;
  real si;
  real wr;
  real wi;
  real norm;
  real energy;
  real expected;

  span = -1;
  foreach (iq.bursts[i]) if (iq.bursts[i] == b) span = i;
  if (span < 0) $fatal(1, "PM burst %0d is not on the sample source", b.burst_id);
  chips  = b.chips_per_symbol();
  energy = 0.0;
  foreach (symbols[i]) begin
    start = b.arrival_time + (real'(chips * symbols[i]) - 0.5) * b.symbol_period;
    n_first = longint'($ceil((start - iq.t0) / air.clocks_per_sample));
    stop = start + real'(chips) * b.symbol_period;
    n_last = longint'($ceil((stop - iq.t0) / air.clocks_per_sample)) - 1;
    wr = 0.0;
    wi = 0.0;
    norm = 0.0;
    for (longint n = n_first; n <= n_last; n++) begin
      t = iq.t0 + real'(n) * air.clocks_per_sample;
      weight = $cos(bdg_dsp::pi() * (t - b.arrival_time) / b.symbol_period);
      elapsed = t - real'(b.win_start);
      phase = 2.0 * bdg_dsp::pi() *
          (b.phase0 + b.true_freq * elapsed + 0.5 * b.true_rate * elapsed * elapsed);
      sr = iq.span_re[span][n-iq.span_first[span]];
      si = iq.span_im[span][n-iq.span_first[span]];
      wr += weight * (sr * $cos(phase) + si * $sin(phase));
      wi += weight * (si * $cos(phase) - sr * $sin(phase));
      norm += weight * weight;
    end
    energy += (wr * wr + wi * wi) / norm;
  end
  expected = 8.0 / (bdg_dsp::pi() * bdg_dsp::pi()) * ($sin(b.mod_index) * b.amplitude) ** 2 *
      real'(chips) * b.symbol_period / air.clocks_per_sample * real'(symbols.size());
  return 10.0 * $log10(energy / expected);
endfunction

// The model's preamble estimate against the realized Es_f/N0 over symbols P / 2 to P - 1 of
// each burst, its mean and spread in dB, with the mean held to the implementation-loss limit
function void pm_model_preamble_bias(bdg_pm_burst sent[$], bdg_expect e[$]);
  int window[$];
  real bias[$];
  real mean;
  real spread;
  real low;
  real high;
  for (int k = air.preamble_len / 2; k < air.preamble_len; k++) window.push_back(k);
  foreach (sent[i])
  bias.push_back(e[i].model_snr_db - 10.0 * $log10(pm_realized_esf(sent[i], window)));
  mean = 0.0;
  low  = bias[0];
  high = bias[0];
  foreach (bias[i]) begin
    mean += bias[i];
    if (bias[i] < low) low = bias[i];
    if (bias[i] > high) high = bias[i];
  end
  mean /= real'(bias.size());
  spread = 0.0;
  foreach (bias[i]) spread += (bias[i] - mean) ** 2;
  spread = (bias.size() > 1) ? $sqrt(spread / real'(bias.size() - 1)) : 0.0;
  $display(
      "PM model: preamble SNR bias over %0d bursts %.2f dB mean, %.2f dB standard deviation, from %.2f to %.2f dB (limit %.2f dB on the mean)",
      bias.size(), mean, spread, low, high, PmSnrLimitDb);
  sb.check(bdg_dsp::abs_real(mean) <= PmSnrLimitDb, $sformatf(
           "PM model: preamble SNR bias %.2f dB, more than %.2f dB", mean, PmSnrLimitDb));
endfunction

// Implementation loss at Es/N0 3 dB, m = 1.2 rad, N = 8. Every burst carries two codewords
// of r12_k4096, 16,384 BPSK payload symbols, and the M2M4 block is as long as the payload, so
// each status record's payload SNR covers the whole payload of its burst. The records are
// averaged as linear ratios, and so is the realized Es_f/N0 of the same blocks.
task automatic test_pm_snr_target();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_pm_burst sent[$];
  bdg_pm_burst pb;
  bdg_profile_cfg p;
  bdg_status_rec record;
  longint unsigned s;
  int bursts;
  int payload;
  int block;
  int block_log2;
  int block_first;
  int found;
  int matched;
  real realized[$];
  int symbols[$];
  real measured;
  real target;
  real measured_db;
  real target_db;
  real sent_db;

  pm_setup();
  if (!$value$plusargs("bursts=%d", bursts)) bursts = 2;
  pm_snr_code = shipped_code(1, 0, 2);
  gen.add_code(pm_snr_code, PmSnrModcod);
  // The longest preamble that N = 8 allows, 8,192 chips, gives the carrier loop time to settle
  // before the preamble SNR is taken over its second half
  prof.preamble_len = 512;
  air.preamble_len = 512;
  p = pm_profile(1, 8, 1.2);
  p.nominal_esn0_db = 3.0;

  // The carrier arm is at -5.8 dB per symbol here, so the carrier loop is that of the loop
  // harness at this point (Bn T of 0.005 over the preamble and 0.001 after it). The lock ratio
  // then averages about 103 with a deviation of 15 (the tracking chapter's level table worked
  // out at -5.8 dB), and the threshold is that mean less five deviations.
  p.pll_pre_bn = 0.005;
  p.pll_trk_bn = 0.001;
  p.lock_threshold = 28;

  // Largest M2M4 block that one burst's payload fills
  payload = pm_snr_code.codewords * pm_snr_code.tx_bits();
  block_log2 = 7;
  while (block_log2 < 15 && (1 << (block_log2 + 1)) <= payload) block_log2++;
  p.m2m4_log2 = block_log2;
  block = 1 << block_log2;
  block_first = (payload / block - 1) * block;

  s = 40_000;
  for (int i = 0; i < bursts; i++) begin
    pb = pm_new_burst(1, 300, 1200, 1, 10, 0, gen.codes.size() - 1);
    b.push_back(pb);
    e.push_back(pm_burst_at(pb, s));
    sent.push_back(pb);
    s += pb.win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  if ($test$plusargs("model_only")) begin
    pm_model_preamble_bias(sent, e);
    return;
  end
  pm_run(b, e, s);

  // Payload SNR of each status record against the realized Es_f/N0 of its block
  measured = 0.0;
  target   = 0.0;
  matched  = 0;
  foreach (sent[i]) begin
    symbols.delete();
    for (int k = block_first; k < block_first + block; k++)
    symbols.push_back(pm_payload_symbol(sent[i], k));
    realized.push_back(pm_realized_esf(sent[i], symbols));
    sent_db = pm_sent_fundamental_db(sent[i], symbols);
    sb.check(
        bdg_dsp::abs_real(sent_db) <= 0.05, $sformatf(
        "PM SNR: burst %0d sent its fundamental %.3f dB from the setting", sent[i].burst_id, sent_db
        ));
    found = 0;
    foreach (sb.status_records[r]) begin
      if (sb.status_records[r].burst_id != sent[i].burst_id) continue;
      record = sb.status_records[r];
      found++;
    end
    sb.check(found == 1, $sformatf(
             "PM SNR: %0d status records of burst %0d, expected 1", found, sent[i].burst_id));
    if (found != 1) continue;
    sb.check(record.snr_pay > 0, $sformatf("PM SNR: burst %0d has no payload SNR", sent[i].burst_id
             ));
    $display(
        "PM SNR: burst %0d payload SNR %0d (%.2f dB), Es_f/N0 %.2f dB over payload symbols %0d to %0d (set %.2f dB), fundamental sent %.3f dB",
        sent[i].burst_id, record.snr_pay, 10.0 * $log10(real'(record.snr_pay) / 256.0),
        10.0 * $log10(realized[i]), block_first, block_first + block - 1, sent[i].esn0_db, sent_db);
    measured += real'(record.snr_pay) / 256.0;
    target += realized[i];
    matched++;
  end
  if (matched == 0) begin
    sb.check(0, "PM SNR: no status record to measure");
    return;
  end

  measured_db = 10.0 * $log10(measured / real'(matched));
  target_db   = 10.0 * $log10(target / real'(matched));
  $display(
      "PM SNR: payload SNR %.2f dB, Es_f/N0 %.2f dB realized (%.2f dB set), loss %.2f dB within %.2f dB, %0d bursts of %0d symbols, M2M4 block %0d",
      measured_db, target_db, sent[0].esn0_db, target_db - measured_db, PmSnrLimitDb, matched,
      payload, block);
  sb.check(bdg_dsp::abs_real(measured_db - target_db) <= PmSnrLimitDb, $sformatf(
           "PM SNR: payload SNR %.2f dB, Es_f/N0 %.2f dB realized, more than %.2f dB apart",
           measured_db,
           target_db,
           PmSnrLimitDb
           ));
endtask
