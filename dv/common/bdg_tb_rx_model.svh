// Floating-point receive chain: front end, acquisition search, tracking loops, SNR and LLRs
// Front end at the behaviour level, in floating point with the scaling and the 18-bit rail
// clamps of the specification. Filters are applied without delay, which is what the window
// opening one group delay late gives at the ports.
class bdg_fe_model;

  int cic_ratio = 1;
  int cic_shift = 0;
  real cic_gain = 1.0;
  bit hb_enable = 1;
  real fir[];
  real halfband[];
  int agc_target = 0;
  int agc_shift = 6;
  bit agc_hold = 1;
  real agc_gain;

  // Rail clamps, sat(18, ...) after the CIC shift, the CIC gain, the FIR and the halfband.
  // clamped[stage][rail][sign] counts the values of the last run that hit a clamp (rail 0 is I,
  // sign 0 the positive limit) and rail_values[stage] the values per rail. The static totals
  // add up every run with the clamps on since the start of the simulation.
  localparam int RailMax = 131071;
  localparam int RailMin = -131072;
  localparam int Stages = 4;
  localparam int StageCicShift = 0;
  localparam int StageCicGain = 1;
  localparam int StageFir = 2;
  localparam int StageHalfband = 3;
  bit clamp_rails = 1;
  longint clamped[Stages][2][2];
  longint rail_values[Stages];
  static longint clamped_total[Stages][2][2];
  static longint rail_values_total[Stages];

  function new();
    int c[14];
    c = '{94, 0, -393, 0, 1123, 0, -2624, 0, 5558, 0, -12047, 0, 41067, 65536};
    halfband = new[27];
    for (int i = 0; i < 27; i++) halfband[i] = real'(c[(i<=13)?i : 26-i]) / 131072.0;
  endfunction

  function void set_profile(bdg_profile_cfg p);
    cic_ratio = p.cic_ratio;
    cic_shift = p.cic_shift;
    cic_gain = real'(p.cic_gain) / 32768.0;
    hb_enable = p.hb_enable;
    agc_target = p.agc_target;
    agc_shift = p.agc_shift;
    agc_hold = p.agc_hold;
    fir = new[2 * FIR_HALF_TAPS - 1];
    foreach (fir[i]) fir[i] = p.fir_tap_value(i);
  endfunction

  // The model clamps the value before rounding, so a value less than an LSB beyond a limit
  // counts as clamped where the bit-exact rule only rounds it onto the limit.
  function real clamp(real value, int stage, int rail);
    if (value > real'(RailMax)) begin
      clamped[stage][rail][0]++;
      clamped_total[stage][rail][0]++;
      return real'(RailMax);
    end
    if (value < real'(RailMin)) begin
      clamped[stage][rail][1]++;
      clamped_total[stage][rail][1]++;
      return real'(RailMin);
    end
    return value;
  endfunction

  function void clamp_stage(bdg_cvec x, int stage);
    if (!clamp_rails) return;
    rail_values[stage] += x.re.size();
    rail_values_total[stage] += x.re.size();
    foreach (x.re[n]) begin
      x.re[n] = clamp(x.re[n], stage, 0);
      x.im[n] = clamp(x.im[n], stage, 1);
    end
  endfunction

  function longint clamped_sum(int stage);
    return clamped[stage][0][0] + clamped[stage][0][1] + clamped[stage][1][0] +
        clamped[stage][1][1];
  endfunction

  static function string stage_name(int stage);
    case (stage)
      StageCicShift: return "CIC shift";
      StageCicGain: return "CIC gain";
      StageFir: return "FIR";
      default: return "halfband";
    endcase
  endfunction

  // Clamped values per stage as +I -I +Q -Q of the values per rail, of the last run or in total
  static function string format_counts(longint counts[Stages][2][2], longint values[Stages]);
    string text;
    string name;
    text = "";
    for (int stage = 0; stage < Stages; stage++) begin
      name = stage_name(stage);
      if (stage > 0) text = {text, ", "};
      text = {
        text,
        $sformatf(
            "%s %0d %0d %0d %0d of %0d",
            name,
            counts[stage][0][0],
            counts[stage][0][1],
            counts[stage][1][0],
            counts[stage][1][1],
            values[stage]
        )
      };
    end
    return text;
  endfunction

  function string clamp_report();
    return format_counts(clamped, rail_values);
  endfunction

  static function string total_report();
    return format_counts(clamped_total, rail_values_total);
  endfunction

  static function void filter(bdg_cvec x, real taps[], int step, bdg_cvec y);
    int  half;
    int  count;
    real sr;
    real si;
    int  idx;
    half  = taps.size() / 2;
    count = (x.size() + step - 1) / step;
    y.re  = new[count];
    y.im  = new[count];
    for (int m = 0; m < count; m++) begin
      sr = 0.0;
      si = 0.0;
      foreach (taps[k]) begin
        idx = m * step + half - k;
        if (idx < 0 || idx >= x.size()) continue;
        sr += taps[k] * x.re[idx];
        si += taps[k] * x.im[idx];
      end
      y.re[m] = sr;
      y.im[m] = si;
    end
  endfunction

  // Input samples x from the window's first sample; the NCO removes freq (cycles per input
  // sample) and rate (cycles per input sample squared). Output on the 12-bit scale.
  function void run(bdg_cvec x, real freq, real rate, bdg_cvec y);
    bdg_cvec mixed;
    bdg_cvec stage;
    bdg_cvec out;
    real boxcar[];
    real phase;
    real level;
    real gain;
    foreach (clamped[stage, rail, sign]) clamped[stage][rail][sign] = 0;
    foreach (rail_values[stage]) rail_values[stage] = 0;
    mixed = new(x.size());
    foreach (x.re[n]) begin
      phase = -2.0 * bdg_dsp::pi() * (freq * real'(n) + 0.5 * rate * real'(n) * real'(n - 1));
      mixed.re[n] = x.re[n] * $cos(phase) - x.im[n] * $sin(phase);
      mixed.im[n] = x.re[n] * $sin(phase) + x.im[n] * $cos(phase);
    end

    // CIC as five cascaded boxcars of length R, then decimation. The boxcars already carry the
    // CIC's gain of R^5, so only the shift and gain of the normalization follow. Rails are in
    // 18-bit LSBs from here to the AGC.
    stage = mixed;
    if (cic_ratio > 1) begin
      boxcar = new[cic_ratio];
      foreach (boxcar[k]) boxcar[k] = 1.0;
      for (int s = 0; s < 4; s++) begin
        out = new();
        filter(stage, boxcar, 1, out);
        stage = out;
      end
      out = new();
      filter(stage, boxcar, cic_ratio, out);
      stage = out;
    end
    foreach (stage.re[n]) begin
      stage.re[n] /= $pow(2.0, real'(cic_shift));
      stage.im[n] /= $pow(2.0, real'(cic_shift));
    end
    clamp_stage(stage, StageCicShift);
    foreach (stage.re[n]) begin
      stage.re[n] *= cic_gain;
      stage.im[n] *= cic_gain;
    end
    clamp_stage(stage, StageCicGain);

    out = new();
    filter(stage, fir, 1, out);
    stage = out;
    clamp_stage(stage, StageFir);
    if (hb_enable) begin
      out = new();
      filter(stage, halfband, 2, out);
      stage = out;
      clamp_stage(stage, StageHalfband);
    end

    // AGC as specified, without the rounding of the 12-bit output
    gain = 1.0;
    foreach (stage.re[n]) begin
      stage.re[n] = stage.re[n] * gain / 64.0;
      stage.im[n] = stage.im[n] * gain / 64.0;
      if (!agc_hold) begin
        level = bdg_dsp::abs_real(stage.re[n]) + bdg_dsp::abs_real(stage.im[n]);
        gain += gain * (real'(agc_target) - level) / $pow(2.0, real'(12 + agc_shift));
        if (gain < 256.0 / 65536.0) gain = 256.0 / 65536.0;
        if (gain > 16.0) gain = 16.0;
      end
    end
    agc_gain = gain;
    y.re = stage.re;
    y.im = stage.im;
  endfunction

endclass

// Acquisition result of the model
class bdg_acq_result;
  bit  detect;
  int  hyp;
  int  bin;
  real index;
  real freq;
  real phase;
  real peak;
  real noise_sum;
  real cells;
  real amplitude;
endclass

// Coherent segment sums over timing hypotheses, zero-padded FFT over segments, CFAR test
class bdg_acq_model;

  int preamble_len = 256;
  int seg_len = 8;
  int fft_size = 64;
  int win_sym = 32;
  int bin_limit = 8;
  real alpha = 20.0;
  int hyp_count;
  bit preamble[];

  // Grid of the last search, hypothesis-major
  real grid[];

  function void set_preamble(bit [23:0] poly, bit [23:0] seed);
    bdg_lfsr::bits(32'(poly), 32'(seed), preamble_len, preamble);
  endfunction

  function int bin_of(int k);
    return (k < fft_size / 2) ? k : k - fft_size;
  endfunction

  function bit searched(int k);
    return bin_of(k) <= bin_limit && bin_of(k) >= -bin_limit;
  endfunction

  // Peak offset of a parabola through three cells, 0 when they are equal
  static function real parabola(real left, real peak, real right);
    if (left - 2.0 * peak + right == 0.0) return 0.0;
    return 0.5 * (left - right) / (left - 2.0 * peak + right);
  endfunction

  // x holds the window at 2 samples per symbol; sign_add uses only the preamble's sign,
  // as the lanes do
  function void search(bdg_cvec x, bdg_acq_result res);
    int segments;
    real sr[];
    real si[];
    real best;
    int best_h;
    int best_k;
    real total;
    real power;
    real neigh;
    int idx;
    real left_t;
    real right_t;
    real left_f;
    real right_f;
    real delta;
    real best_re;
    real best_im;
    int cells;

    segments = preamble_len / seg_len;
    hyp_count = 2 * win_sym;
    grid = new[hyp_count * fft_size];
    best = -1.0;
    best_h = 0;
    best_k = 0;
    total = 0.0;
    cells = 0;
    for (int h = 0; h < hyp_count; h++) begin
      sr = new[fft_size];
      si = new[fft_size];
      foreach (sr[k]) begin
        sr[k] = 0.0;
        si[k] = 0.0;
      end
      for (int s = 0; s < segments; s++)
      for (int i = 0; i < seg_len; i++) begin
        idx = h + 2 * (s * seg_len + i);
        if (idx >= x.size()) continue;
        sr[s] += preamble[s*seg_len+i] ? -x.re[idx] : x.re[idx];
        si[s] += preamble[s*seg_len+i] ? -x.im[idx] : x.im[idx];
      end
      bdg_dsp::fft(sr, si);
      for (int k = 0; k < fft_size; k++) begin
        power = sr[k] * sr[k] + si[k] * si[k];
        grid[h*fft_size+k] = power;
        if (!searched(k)) continue;
        total += power;
        cells++;
        if (power > best) begin
          best = power;
          best_h = h;
          best_k = k;
          best_re = sr[k];
          best_im = si[k];
        end
      end
    end

    // Neighbours of the peak, 0 where the cell was not searched
    left_t = (best_h > 0) ? grid[(best_h-1)*fft_size+best_k] : 0.0;
    right_t = (best_h < hyp_count - 1) ? grid[(best_h+1)*fft_size+best_k] : 0.0;
    left_f = searched((best_k + fft_size - 1) % fft_size) ?
        grid[best_h*fft_size+(best_k+fft_size-1)%fft_size] : 0.0;
    right_f = searched((best_k + 1) % fft_size) ? grid[best_h*fft_size+(best_k+1)%fft_size] : 0.0;
    neigh = best + left_t + right_t + left_f + right_f;

    res.peak = best;
    res.noise_sum = total - neigh;
    res.cells = real'(cells);
    res.detect = (best * real'(cells) > alpha * res.noise_sum);
    res.hyp = best_h;
    res.bin = bin_of(best_k);

    // Parabolic interpolation on both axes
    res.index = real'(best_h) + parabola(left_t, best, right_t);
    delta = parabola(left_f, best, right_f);
    res.freq = (real'(res.bin) + delta) / real'(fft_size * seg_len);
    res.phase = $atan2(best_im, best_re) / (2.0 * bdg_dsp::pi());
    res.amplitude = $sqrt(best) / real'(preamble_len);
  endfunction

endclass

// Symbol-domain tracking: the timing loop, then a carrier loop with a data-aided detector on
// known symbols, unique-word ambiguity, SNR and LLRs
class bdg_track_model;

  // Timing loop, off until its gains are set
  bdg_tb_timing_loop timing;

  // Carrier loop gains per radian, on known symbols (pre) and elsewhere
  real pre_k1 = 0.05;
  real pre_k2 = 0.001;
  real pre_k3 = 0.0;
  real pll_k1 = 0.05;
  real pll_k2 = 0.001;
  real pll_k3 = 0.0;
  real llr_gain = 4.0;
  bit costas = 0;

  // Outputs
  real sym_re[];
  real sym_im[];
  real phase_err[];
  real theta_hist[];
  int slips;
  real snr_pre_db;
  real snr_pay_db;
  real signal_amp;
  real noise_var;

  function new();
    timing = new();
  endfunction

  // known[k] holds the known symbol (or 0 where unknown); count symbols from start_pos
  // (samples at 2 per symbol), carrier seeded with freq (cycles per symbol) and phase (cycles)
  function void run(bdg_cvec x, real start_pos, real freq, real phase, int count, real known_re[],
                    real known_im[], bit qpsk_from[], int uw_at[$], real uw_re[]);
    real theta;
    real f_int;
    real r_int;
    real dr;
    real di;
    real mr;
    real mi;
    real err;
    real corr_r;
    real corr_i;
    int  rot;
    int  uw_next;
    sym_re = new[count];
    sym_im = new[count];
    phase_err = new[count];
    theta_hist = new[count];
    timing.run(x, start_pos, count, known_re);

    theta = 2.0 * bdg_dsp::pi() * phase;
    f_int = 2.0 * bdg_dsp::pi() * freq;
    r_int = 0.0;
    slips = 0;
    rot = 0;
    uw_next = 0;
    for (int k = 0; k < count; k++) begin
      dr = timing.on_re[k] * $cos(-theta) - timing.on_im[k] * $sin(-theta);
      di = timing.on_re[k] * $sin(-theta) + timing.on_im[k] * $cos(-theta);

      // Unique word: rotate by the nearest quarter turn, counted as a slip when nonzero
      if (uw_next < uw_at.size() && k == uw_at[uw_next] + 63) begin
        corr_r = 0.0;
        corr_i = 0.0;
        for (int j = 0; j < 64; j++) begin
          corr_r += sym_re[k-63+j] * uw_re[j];
          corr_i += sym_im[k-63+j] * uw_re[j];
        end
        if (corr_r > 0 && corr_r >= bdg_dsp::abs_real(corr_i)) rot = 0;
        else if (corr_i > 0 && corr_i > bdg_dsp::abs_real(corr_r)) rot = 1;
        else if (corr_r < 0 && -corr_r >= bdg_dsp::abs_real(corr_i)) rot = 2;
        else rot = 3;
        if (rot != 0) begin
          slips++;
          theta += real'(rot) * bdg_dsp::pi() / 2.0;
        end
        uw_next++;
      end

      // Phase detector: known symbol, else decision directed
      if (known_re[k] != 0.0 || known_im[k] != 0.0) begin
        mr = known_re[k];
        mi = known_im[k];
      end else if (qpsk_from[k]) begin
        mr = (dr >= 0.0) ? 1.0 : -1.0;
        mi = (di >= 0.0) ? 1.0 : -1.0;
      end else begin
        mr = (dr >= 0.0) ? 1.0 : -1.0;
        mi = 0.0;
      end
      if (costas && known_re[k] == 0.0 && known_im[k] == 0.0 && !qpsk_from[k]) err = dr * di;
      else err = $atan2(di * mr - dr * mi, dr * mr + di * mi);
      theta_hist[k] = theta;
      sym_re[k] = dr;
      sym_im[k] = di;
      phase_err[k] = err;

      // Third-order carrier loop
      if (known_re[k] != 0.0 || known_im[k] != 0.0) begin
        r_int += pre_k3 * err;
        f_int += pre_k2 * err + r_int;
        theta += pre_k1 * err + f_int;
      end else begin
        r_int += pll_k3 * err;
        f_int += pll_k2 * err + r_int;
        theta += pll_k1 * err + f_int;
      end
    end
  endfunction

  // Es/N0 from known symbols in [first, last)
  function real snr_known(real known_re[], real known_im[], int first, int last);
    real amp;
    real err;
    int  count;
    amp   = 0.0;
    count = 0;
    for (int k = first; k < last; k++) begin
      amp += sym_re[k] * known_re[k] + sym_im[k] * known_im[k];
      count++;
    end
    amp /= real'(count);
    err = 0.0;
    for (int k = first; k < last; k++)
    err += (sym_re[k] - amp * known_re[k]) ** 2 + (sym_im[k] - amp * known_im[k]) ** 2;
    err /= real'(count);
    signal_amp = amp;
    noise_var  = err;
    return 10.0 * $log10(amp * amp / (err + 1e-30));
  endfunction

  // M2M4 estimate of Es/N0 over symbols [first, last) for a constant-modulus constellation
  function real snr_m2m4(int first, int last);
    real m2;
    real m4;
    real p;
    real s;
    int  count;
    m2 = 0.0;
    m4 = 0.0;
    count = last - first;
    for (int k = first; k < last; k++) begin
      p = sym_re[k] * sym_re[k] + sym_im[k] * sym_im[k];
      m2 += p;
      m4 += p * p;
    end
    m2 /= real'(count);
    m4 /= real'(count);
    s = 2.0 * m2 * m2 - m4;
    if (s <= 0.0) return -30.0;
    s = $sqrt(s);
    return 10.0 * $log10(s / (m2 - s + 1e-30));
  endfunction

  // Demapper gain of every payload symbol. payload_at lists the burst symbols of the payload in
  // order with the unique words left out, and block is B. Blocks 0 and 1 take first_gain, block
  // b from 2 on the M2M4 gain of block b - 2, and a block whose Es or N0 is not above 0 leaves
  // the gain in use. scale is llr_scale / 16, divided by sqrt(2) for QPSK.
  function void payload_gains(int payload_at[$], int block, real first_gain, real scale,
                              output real gains[]);
    real m2;
    real m4;
    real power;
    real es;
    real n0;
    real gain;
    int  from;
    gains = new[payload_at.size()];
    gain  = first_gain;
    foreach (payload_at[i]) begin
      if (i % block == 0 && i >= 2 * block) begin
        from = i - 2 * block;
        m2   = 0.0;
        m4   = 0.0;
        for (int k = from; k < from + block; k++) begin
          power = sym_re[payload_at[k]] ** 2 + sym_im[payload_at[k]] ** 2;
          m2 += power;
          m4 += power * power;
        end
        m2 /= real'(block);
        m4 /= real'(block);
        es = 2.0 * m2 * m2 - m4;
        es = (es > 0.0) ? $sqrt(es) : 0.0;
        n0 = m2 - es;
        if (es > 0.0 && n0 > 0.0) gain = 4.0 * $sqrt(es) / n0 * scale;
      end
      gains[i] = gain;
    end
  endfunction

  // 6-bit LLRs, positive for bit 0, rounded with halves toward plus infinity
  function int llr6(real value, real scale);
    int q;
    q = int'($floor(value * scale + 0.5));
    if (q > 31) q = 31;
    if (q < -31) q = -31;
    return q;
  endfunction

endclass

// Profile check and truncated codewords as the specification gives them
class bdg_spec_rules;

  // Valid profile, with the PM rules when pm is set (sc_cycles is the CARRIER field's N)
  static function bit profile_valid(bdg_profile_cfg p, bit pm, int sc_cycles);
    int span;
    bit ok;
    span = p.seg_len * (1 << p.fft_log2);
    ok = p.preamble_len >= 256 && p.preamble_len <= 8192 && p.seg_len >= 8 && p.seg_len <= 64 &&
        p.fft_log2 >= 6 && p.fft_log2 <= 10 && span >= p.preamble_len && p.win_sym % 32 == 0 &&
        p.win_sym >= 32 && p.win_sym <= 1024 && p.cic_ratio >= 1 && p.cic_ratio <= 2048;
    if (!pm) return ok;
    return ok && sc_cycles >= 1 && sc_cycles <= 16 && 2 * sc_cycles * p.preamble_len <= 8192 &&
        span >= 2 * sc_cycles * p.preamble_len && p.win_sym >= 8 * sc_cycles;
  endfunction

  // Frame record flags of a burst whose symbols stop at first_missing (-1 for a whole burst).
  // A codeword is flagged when its last payload symbol is missing, so the end of a unique word
  // is no boundary.
  static function void truncated_flags(int first_missing, int preamble_len, int codewords,
                                       int payload_symbols, output bit flags[$]);
    int last;
    flags.delete();
    for (int c = 0; c < codewords; c++) begin
      last = preamble_len + HEADER_SYMBOLS + (c + 1) * (UW_SYMBOLS + payload_symbols) - 1;
      flags.push_back(first_missing >= 0 && first_missing <= last);
    end
  endfunction

endclass
