// Register-level helpers: profiles from a few numbers, schedule entries, modcod pages, rings

// One receive profile in engineering units
class bdg_profile_cfg;

  // Rates
  real symbol_rate = 25.0e6;
  real clock_hz = 425.0e6;
  real input_rate = 100.0e6;
  int cic_ratio = 1;
  bit hb_enable = 1;
  real rolloff = 0.35;

  // Front end scaling: CIC normalization gain, FIR gain at DC, AGC
  int cic_shift = 0;
  int cic_gain = 65535;
  real fir_dc_gain = 6.0;
  int agc_target = 300;
  int agc_shift = 6;
  bit agc_hold = 0;

  // Front-end pipeline latency L in clocks, added to the group delay register
  int fe_latency = 57;

  // Noise per rail at the input and nominal Es/N0, for levels and loop gains
  real input_noise_rms = 2000.0;
  real nominal_esn0_db = 6.0;

  // Acquisition
  int preamble_len = 256;
  int seg_len = 8;
  int fft_log2 = 6;
  int win_sym = 32;
  int bin_limit = 8;
  real alpha_ratio = 16.0;

  // Loops as noise bandwidths per symbol, detector gains per radian on the 16-bit rails
  real tim_bn = 0.01;
  real pll_pre_bn = 0.02;
  real pll_trk_bn = 0.005;
  bit payload_qpsk = 1;
  bit dd_mode = 1;
  int lock_threshold = 128;

  // Demapper
  int m2m4_log2 = 7;
  int llr_scale = 16;

  // FIR taps, 17 halves of an odd symmetric filter
  int fir_taps[FIR_HALF_TAPS];

  function real cic_norm();
    return $pow(real'(cic_ratio), 5.0) / $pow(2.0, real'(cic_shift)) * real'(cic_gain) / 32768.0;
  endfunction

  // Input samples of delay through the filters, and the group delay register in clocks
  function real delay_samples();
    return 5.0 * real'(cic_ratio - 1) / 2.0 + 16.0 * real'(cic_ratio) +
        13.0 * real'(cic_ratio) * (hb_enable ? 1.0 : 0.0);
  endfunction

  function int group_delay();
    return int'(delay_samples() * clock_hz / input_rate + 0.5) + fe_latency;
  endfunction

  function real fir_rate_sps();
    return input_samples_per_symbol() / real'(cic_ratio);
  endfunction

  // Noise power of the CIC's output samples against white input, sum h^2 / (sum h)^2 over the
  // taps of (1 + z^-1 + ... + z^-(R-1))^5; 1 at R = 1
  function real cic_noise_gain();
    real taps  [];
    real next  [];
    real power;
    taps = new[1];
    taps[0] = 1.0;
    for (int stage = 0; stage < 5; stage++) begin
      next = new[taps.size() + cic_ratio - 1];
      foreach (next[i]) next[i] = 0.0;
      foreach (taps[i]) for (int k = 0; k < cic_ratio; k++) next[i+k] += taps[i];
      taps = next;
    end
    power = 0.0;
    foreach (taps[i]) power += taps[i] * taps[i];
    return power / $pow(real'(cic_ratio), 10.0);
  endfunction

  // Noise rms per rail at the 12-bit output with unit AGC gain, and the symbol amplitude
  function real output_noise_rms();
    return input_noise_rms * cic_norm() * $sqrt(cic_noise_gain()) * fir_dc_gain /
        $sqrt(fir_rate_sps()) / 64.0;
  endfunction

  function real output_symbol_amp(real esn0_db);
    real amp_in;
    amp_in = $sqrt(
        $pow(
            10.0, esn0_db / 10.0
        ) * 2.0 * input_noise_rms * input_noise_rms / input_samples_per_symbol()
    );
    return amp_in * cic_norm() * fir_dc_gain / 64.0;
  endfunction

  // Detector gains per radian (carrier) and per sample (timing). A symbol rail is 6 times the
  // 12-bit sample. The AGC starts at unity and settles over about a thousand symbols, so the
  // preamble sees roughly unity gain and the payload the settled gain agc_payload_gain.
  real agc_payload_gain = 1.0;

  function real rail_amp(real agc_gain);
    return 6.0 * agc_gain * output_symbol_amp(nominal_esn0_db);
  endfunction

  function real pll_kd_pre();
    return rail_amp(1.0);
  endfunction

  function real pll_kd_trk(bit qpsk);
    return qpsk ? $sqrt(2.0) * rail_amp(agc_payload_gain) : rail_amp(agc_payload_gain);
  endfunction

  function real tim_kd();
    real a;
    a = rail_amp(1.0);
    return 0.6 * a * a / 4096.0;
  endfunction

  function int fft_size();
    return 1 << fft_log2;
  endfunction

  function real input_samples_per_symbol();
    return input_rate / symbol_rate;
  endfunction

  // Clocks per front-end output sample, Q16.16
  function bit [31:0] sample_period_q16();
    real value;
    value = clock_hz / input_rate * real'(cic_ratio) * (hb_enable ? 2.0 : 1.0);
    return 32'(longint'(value * 65536.0 + 0.5));
  endfunction

  function real sample_period_clocks();
    return real'(sample_period_q16()) / 65536.0;
  endfunction

  function bit [31:0] freq_scale();
    return 32'(longint'(4294967296.0 / real'(fft_size() * seg_len) + 0.5));
  endfunction

  function real bin_cycles_per_symbol();
    return 1.0 / real'(fft_size() * seg_len);
  endfunction

  // Gain word for a value in units of the register (mant x 2^-shift), 16-bit mantissa
  static function bit [31:0] gain_word(real value);
    int  shift;
    real mant;
    if (value <= 0.0) return 32'h0;
    shift = 0;
    mant  = value;
    while (mant < 32768.0 && shift < 63) begin
      mant *= 2.0;
      shift++;
    end
    while (mant >= 65536.0 && shift > 0) begin
      mant /= 2.0;
      shift--;
    end
    if (mant >= 65536.0) mant = 65535.0;
    return {10'h0, 6'(shift), 16'(int'(mant))};
  endfunction

  // Second-order loop coefficients (proportional and integral, per radian) for a noise
  // bandwidth bn per symbol and damping 0.707
  static function void second_order(real bn, output real g1, output real g2);
    real zeta;
    real wn;
    zeta = 0.7071;
    wn   = 8.0 * zeta * bn / (4.0 * zeta * zeta + 1.0);
    g1   = 2.0 * zeta * wn;
    g2   = wn * wn;
  endfunction

  // Third-order loop coefficients per radian (Bn in symbols), the usual design with
  // a = 1.1 wn, b = 2.4 wn^2, c = wn^3 and Bn about 0.7845 wn
  static function void third_order(real bn, output real g1, output real g2, output real g3);
    real wn;
    wn = bn / 0.7845;
    g1 = 2.4 * wn;
    g2 = 1.1 * wn * wn;
    g3 = wn * wn * wn;
  endfunction

  // Matched filter at the FIR rate with the chosen DC gain, taps in units of 2^-16
  function void design_fir();
    real taps[];
    real sum;
    taps = new[2 * FIR_HALF_TAPS - 1];
    sum  = 0.0;
    foreach (taps[k]) begin
      taps[k] = bdg_dsp::rrc(real'(k - (FIR_HALF_TAPS - 1)) / fir_rate_sps(), rolloff);
      sum += taps[k];
    end
    for (int k = 0; k < FIR_HALF_TAPS; k++)
    fir_taps[k] = int'(taps[k] / sum * fir_dc_gain * 65536.0);
  endfunction

  function real fir_tap_value(int i);
    return real'(fir_taps[(i<FIR_HALF_TAPS)?i : 2*(FIR_HALF_TAPS-1)-i]) / 65536.0;
  endfunction

endclass

class bdg_regs;

  bdg_axil_master bus;

  function new(bdg_axil_master bus);
    this.bus = bus;
  endfunction

  task automatic write_profile(int index, bdg_profile_cfg p);
    bit [15:0] base;
    real g1;
    real g2;
    real g3;
    real scale;
    base = REG_PROF_BASE + 16'(PROF_STRIDE * index);
    bus.write(base + PROF_FE_CIC, {7'h0, p.hb_enable, 2'h0, 6'(p.cic_shift), 4'h0, 12'(p.cic_ratio)
              });
    bus.write(base + PROF_FE_CIC_GAIN, 32'(p.cic_gain));
    bus.write(base + PROF_FE_AGC, {7'h0, p.agc_hold, 4'h0, 4'(p.agc_shift), 4'h0, 12'(p.agc_target)
              });
    bus.write(base + PROF_SAMPLE_PERIOD, p.sample_period_q16());
    bus.write(base + PROF_GROUP_DELAY, 32'(p.group_delay()));
    bus.write(base + PROF_ACQ_GEOM, {
              4'h0, 4'(p.fft_log2), 1'b0, 7'(p.seg_len), 2'h0, 14'(p.preamble_len)});
    bus.write(base + PROF_ACQ_WIN, {6'h0, 10'(p.bin_limit), 5'h0, 11'(p.win_sym)});
    bus.write(base + PROF_ACQ_ALPHA, 32'(int'(p.alpha_ratio * 256.0)));
    bus.write(base + PROF_ACQ_FREQ_SCALE, p.freq_scale());

    // Timing loop: I integrates -(e ki), period adds -(e kp), both in 2^-32 samples
    bdg_profile_cfg::second_order(p.tim_bn, g1, g2);
    scale = 4294967296.0 / p.tim_kd();
    bus.write(base + PROF_TIM_KP, bdg_profile_cfg::gain_word(g1 * scale));
    bus.write(base + PROF_TIM_KI, bdg_profile_cfg::gain_word(g2 * scale));

    // Carrier loop: mant x 2^-shift = G x 2^32 / (2 pi Kd)
    scale = 4294967296.0 / (2.0 * bdg_dsp::pi() * p.pll_kd_pre());
    bdg_profile_cfg::third_order(p.pll_pre_bn, g1, g2, g3);
    bus.write(base + PROF_PLL_PRE_K1, bdg_profile_cfg::gain_word(g1 * scale));
    bus.write(base + PROF_PLL_PRE_K2, bdg_profile_cfg::gain_word(g2 * scale));
    // Over a short preamble the rate accumulator would only integrate noise, and the rate error
    // it leaves walks the carrier off over the payload, so the preamble's third gain stays 0
    bus.write(base + PROF_PLL_PRE_K3, 32'h0);
    scale = 4294967296.0 / (2.0 * bdg_dsp::pi() * p.pll_kd_trk(p.payload_qpsk));
    bdg_profile_cfg::third_order(p.pll_trk_bn, g1, g2, g3);
    bus.write(base + PROF_PLL_TRK_K1, bdg_profile_cfg::gain_word(g1 * scale));
    bus.write(base + PROF_PLL_TRK_K2, bdg_profile_cfg::gain_word(g2 * scale));
    bus.write(base + PROF_PLL_TRK_K3, bdg_profile_cfg::gain_word(g3 * scale));
    bus.write(base + PROF_PLL_MODE, {16'h0, 8'(p.lock_threshold), 7'h0, p.dd_mode});
    bus.write(base + PROF_DMP, {16'h0, 8'(p.llr_scale), 4'h0, 4'(p.m2m4_log2)});
    for (int k = 0; k < FIR_HALF_TAPS; k++)
      bus.write(base + 16'(PROF_FIR_TAPS + 4 * k), 32'(18'(p.fir_taps[k])));
  endtask

  // Schedule entry at a slot; Doppler in cycles per clock and cycles per clock squared
  task automatic write_entry(int slot, longint unsigned start, longint unsigned length, real freq,
                             real rate, real clocks_per_sample, int mode);
    bit [15:0] base;
    real per_sample;
    real per_sample2;
    base = REG_SCHED_BASE + 16'(SCHED_STRIDE * slot);
    per_sample = freq * clocks_per_sample;
    per_sample2 = rate * clocks_per_sample * clocks_per_sample;
    bus.write(base + SCHED_START_LO, start[31:0]);
    bus.write(base + SCHED_START_HI, start[63:32]);
    bus.write(base + SCHED_LENGTH, 32'(length));
    bus.write(base + SCHED_DOPPLER, 32'(longint'(per_sample * 4294967296.0)));
    bus.write(base + SCHED_DOPPLER_RATE, 32'(longint'(per_sample2 * 72057594037927936.0)));
    bus.write(base + SCHED_MODE, 32'(mode));
  endtask

  // Modcod entry: words 1 to 3 first, then word 0 with valid. Word 0 is packed by bit position,
  // so it does not follow the width of the package's codewords field.
  task automatic write_modcod(int page, int index, bdg_modcod_t e);
    bit [15:0] base;
    bit [31:0] word;
    base = REG_MODCOD_BASE + 16'(16'h400 * page) + 16'(MODCOD_STRIDE * index);
    bus.write(base + 16'h4, {4'h0, e.code_len, 5'h0, e.code_base});
    bus.write(base + 16'h8, e.punct_mask[31:0]);
    bus.write(base + 16'hC, {10'h0, e.info_cols, e.punct_mask[47:32]});
    word = '0;
    word[0] = e.valid;
    word[1] = e.qpsk;
    word[7:2] = 6'(e.codewords);
    word[12:8] = e.lift_m;
    word[20:16] = e.rows;
    word[29:24] = e.cols;
    bus.write(base + 16'h0, word);
  endtask

  task automatic write_code(bdg_tb_code code);
    bdg_circ_t word;
    for (int e = 0; e < code.circulants(); e++) begin
      word = code.circ_word(e);
      bus.write(REG_CODE_BASE + 16'(4 * (code.code_base + e)), {
                word.layer_end, 9'h0, word.col, 2'h0, word.shift_div, 4'h0, word.shift_mod});
    end
  endtask

  task automatic write_air(bdg_air_cfg air);
    bus.write(REG_PRE_POLY, 32'(air.pre_poly));
    bus.write(REG_PRE_SEED, 32'(air.pre_seed));
    bus.write(REG_UW_LO, air.unique_word[31:0]);
    bus.write(REG_UW_HI, air.unique_word[63:32]);
    bus.write(REG_DERAND_POLY, air.derand_poly);
    bus.write(REG_DERAND_SEED, air.derand_seed);
  endtask

  task automatic write_rings(longint unsigned frame_base, int frame_size,
                             longint unsigned status_base, int status_size);
    bus.write(REG_FR_BASE_LO, frame_base[31:0]);
    bus.write(REG_FR_BASE_HI, frame_base[63:32]);
    bus.write(REG_FR_SIZE, 32'(frame_size));
    bus.write(REG_FR_TAIL, 32'h0);
    bus.write(REG_ST_BASE_LO, status_base[31:0]);
    bus.write(REG_ST_BASE_HI, status_base[63:32]);
    bus.write(REG_ST_SIZE, 32'(status_size));
    bus.write(REG_ST_TAIL, 32'h0);
  endtask

endclass

// Combiner register map
class bdg_cmb_map;
  localparam logic [15:0] Ctrl = 16'h0200;
  localparam logic [15:0] Dref = 16'h0204;
  localparam logic [15:0] WinDelay = 16'h0208;
  localparam logic [15:0] Block = 16'h020C;
  localparam logic [15:0] PhaseKp = 16'h0210;
  localparam logic [15:0] PhaseKi = 16'h0214;
  localparam logic [15:0] DelayK = 16'h0218;
  localparam logic [15:0] FreqK = 16'h021C;
  localparam logic [15:0] Lock = 16'h0220;
  localparam logic [15:0] LockCount = 16'h0224;
  localparam logic [15:0] Weights = 16'h0228;
  localparam logic [15:0] Tau0 = 16'h0230;
  localparam logic [15:0] TauRate = 16'h0234;
  localparam logic [15:0] Theta0 = 16'h0238;
  localparam logic [15:0] Fringe = 16'h023C;
  localparam logic [15:0] T0Lo = 16'h0240;
  localparam logic [15:0] T0Hi = 16'h0244;
  localparam logic [15:0] Status = 16'h0260;
  localparam logic [15:0] Tau = 16'h0264;
  localparam logic [15:0] Theta = 16'h0268;
  localparam logic [15:0] FreqCorr = 16'h026C;
  localparam logic [15:0] R0I = 16'h0270;
  localparam logic [15:0] R0Q = 16'h0274;
  localparam logic [15:0] PowerA = 16'h0278;
  localparam logic [15:0] PowerB = 16'h027C;
  localparam logic [15:0] Blocks = 16'h0280;

  // Profile word: [1:0] source, [31:16] frequency scale
  localparam int ProfWord = 'h50;

  localparam int CtrlEnable = 0;
  localparam int CtrlModelLoad = 8;
  localparam int StatusAligned = 0;
  localparam int StatusLocked = 1;
  localparam int StatusLoadPending = 8;
endclass

// Combiner settings and the delay and fringe model in register units
class bdg_cmb_settings;
  bit enable = 0;
  int d_ref = 0;
  int win_delay = 0;
  int ks_log2 = 6;
  int kb_log2 = 2;
  bit [31:0] phase_kp = 0;
  bit [31:0] phase_ki = 0;
  bit [31:0] delay_k = 0;
  bit [31:0] freq_k = 0;
  int lock_mag = 0;
  int lock_phase = 0;
  int lock_count = 1;
  int unlock_count = 1;
  int w_a = 32768;
  int w_b = 0;

  // Model: tau in input samples x 2^16, tau_rate in input samples per clock x 2^48, theta in
  // cycles x 2^32, fringe in cycles per clock x 2^48, t0 a time counter value
  longint tau0 = 0;
  longint tau_rate = 0;
  longint theta0 = 0;
  longint fringe = 0;
  longint unsigned t0 = 0;

  // Window delay for the reference delay at a sample period in clocks
  function void set_d_ref(int samples, real clocks_per_sample);
    d_ref = samples;
    win_delay = int'(real'(samples) * clocks_per_sample + 0.5);
  endfunction

  function void set_model(real tau_samples, real rate_samples_per_clock, real theta_cycles,
                          real fringe_cycles_per_clock, longint unsigned epoch);
    real wrapped;
    tau0 = longint'(tau_samples * 65536.0);
    tau_rate = longint'(rate_samples_per_clock * 281474976710656.0);
    wrapped = theta_cycles - $floor(theta_cycles);
    theta0 = longint'(wrapped * 4294967296.0) & 64'hFFFF_FFFF;
    fringe = longint'(fringe_cycles_per_clock * 281474976710656.0);
    t0 = epoch;
  endfunction

  // Model values at time counter T, as the specification evaluates them
  function longint tau_at(longint unsigned t);
    longint elapsed;
    elapsed = longint'(t - t0);
    return tau0 + ((tau_rate * elapsed) >>> 32);
  endfunction

  function longint theta_at(longint unsigned t);
    longint elapsed;
    elapsed = longint'(t - t0);
    return (theta0 + ((fringe * elapsed) >>> 16)) & 64'hFFFF_FFFF;
  endfunction
endclass

// Combiner register helpers, kept apart from bdg_regs so that its users see no change
class bdg_cmb_regs;

  bdg_axil_master bus;

  function new(bdg_axil_master bus);
    this.bus = bus;
  endfunction

  task automatic write_ctrl(bit enable, bit model_load = 0);
    bus.write(bdg_cmb_map::Ctrl, {23'h0, model_load, 7'h0, enable});
  endtask

  // Everything but the model and enable
  task automatic write_settings(bdg_cmb_settings c);
    bus.write(bdg_cmb_map::Dref, 32'(c.d_ref));
    bus.write(bdg_cmb_map::WinDelay, 32'(c.win_delay));
    bus.write(bdg_cmb_map::Block, {20'h0, 4'(c.kb_log2), 4'h0, 4'(c.ks_log2)});
    bus.write(bdg_cmb_map::PhaseKp, c.phase_kp);
    bus.write(bdg_cmb_map::PhaseKi, c.phase_ki);
    bus.write(bdg_cmb_map::DelayK, c.delay_k);
    bus.write(bdg_cmb_map::FreqK, c.freq_k);
    bus.write(bdg_cmb_map::Lock, {16'(c.lock_phase), 16'(c.lock_mag)});
    bus.write(bdg_cmb_map::LockCount, {16'h0, 8'(c.unlock_count), 8'(c.lock_count)});
    bus.write(bdg_cmb_map::Weights, {16'(c.w_b), 16'(c.w_a)});
  endtask

  // Model registers, then the load
  task automatic load_model(bdg_cmb_settings c);
    bus.write(bdg_cmb_map::Tau0, 32'(c.tau0));
    bus.write(bdg_cmb_map::TauRate, 32'(c.tau_rate));
    bus.write(bdg_cmb_map::Theta0, 32'(c.theta0));
    bus.write(bdg_cmb_map::Fringe, 32'(c.fringe));
    bus.write(bdg_cmb_map::T0Lo, c.t0[31:0]);
    bus.write(bdg_cmb_map::T0Hi, c.t0[63:32]);
    write_ctrl(c.enable, 1);
  endtask

  task automatic write_source(int profile, int source, int freq_scale);
    bus.write(REG_PROF_BASE + 16'(PROF_STRIDE * profile + bdg_cmb_map::ProfWord), {
              16'(freq_scale), 14'h0, 2'(source)});
  endtask

endclass
