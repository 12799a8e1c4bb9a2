// Floating-point receive chain of PM bursts: chip search, chip timing, carrier and data arms

// Acquisition in chips. The lanes correlate against the chip pattern, so preamble_len, seg_len
// and win_sym count chips here. Two hypotheses half a chip apart are in quadrature on the
// subcarrier's fundamental, so the detector works on pair cells of hypotheses h and h + 1, and
// the fraction comes from the signed neighbours of the larger cell of the pair.
class bdg_pm_acq_model extends bdg_acq_model;

  int sc_cycles = 1;
  real cell_re[];
  real cell_im[];

  function void set_chip_pattern(bit [23:0] poly, bit [23:0] seed, int symbols, int n);
    bit symbol_bits[];
    sc_cycles = n;
    preamble_len = 2 * n * symbols;
    bdg_lfsr::bits(32'(poly), 32'(seed), symbols, symbol_bits);
    preamble = new[preamble_len];
    foreach (preamble[c]) preamble[c] = symbol_bits[c/(2*n)] ^ bit'(c % 2);
  endfunction

  function real power_at(int h, int k);
    return cell_re[h*fft_size+k] ** 2 + cell_im[h*fft_size+k] ** 2;
  endfunction

  function real pair_at(int h, int k);
    return power_at(h, k) + power_at(h + 1, k);
  endfunction

  // x holds the window at 2 samples per chip
  function void search_pm(bdg_cvec x, bdg_acq_result res);
    int segments;
    real sr[];
    real si[];
    real best;
    real total;
    real neigh;
    real left;
    real right;
    real delta;
    real ratio;
    real c0;
    real cm_re;
    real cm_im;
    real cp_re;
    real cp_im;
    int best_h;
    int best_k;
    int hc;
    int pairs;
    int idx;
    int cells;

    segments = preamble_len / seg_len;
    hyp_count = 2 * win_sym;
    cell_re = new[hyp_count * fft_size];
    cell_im = new[hyp_count * fft_size];
    grid = new[hyp_count * fft_size];

    // Segment sums by chip sign and the zero-padded FFT of each hypothesis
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
        cell_re[h*fft_size+k] = sr[k];
        cell_im[h*fft_size+k] = si[k];
      end
    end

    // Pair cells of hypotheses h and h + 1, the CFAR over the bins searched
    pairs  = hyp_count - 1;
    best   = -1.0;
    best_h = 0;
    best_k = 0;
    total  = 0.0;
    cells  = 0;
    for (int h = 0; h < pairs; h++)
    for (int k = 0; k < fft_size; k++) begin
      grid[h*fft_size+k] = pair_at(h, k);
      if (bin_of(k) > bin_limit || bin_of(k) < -bin_limit) continue;
      total += grid[h*fft_size+k];
      cells++;
      if (grid[h*fft_size+k] > best) begin
        best   = grid[h*fft_size+k];
        best_h = h;
        best_k = k;
      end
    end
    left  = 0.0;
    right = 0.0;
    if (bin_of(best_k) > -bin_limit) left = grid[best_h*fft_size+(best_k+fft_size-1)%fft_size];
    if (bin_of(best_k) < bin_limit) right = grid[best_h*fft_size+(best_k+1)%fft_size];
    neigh = best + left + right;
    if (best_h > 0) neigh += grid[(best_h-1)*fft_size+best_k];
    if (best_h < pairs - 1) neigh += grid[(best_h+1)*fft_size+best_k];
    res.peak = best;
    res.noise_sum = total - neigh;
    res.cells = real'(cells);
    res.detect = (best * real'(cells) > alpha * res.noise_sum);
    res.bin = bin_of(best_k);
    res.hyp = best_h;

    // Larger cell of the peak pair, and the timing error t from its signed neighbours (0 off
    // the window). The first chip lies at hc - 2t samples.
    hc = (power_at(best_h, best_k) >= power_at(best_h + 1, best_k)) ? best_h : best_h + 1;
    c0 = power_at(hc, best_k);
    cm_re = (hc > 0) ? cell_re[(hc-1)*fft_size+best_k] : 0.0;
    cm_im = (hc > 0) ? cell_im[(hc-1)*fft_size+best_k] : 0.0;
    cp_re = (hc < hyp_count - 1) ? cell_re[(hc+1)*fft_size+best_k] : 0.0;
    cp_im = (hc < hyp_count - 1) ? cell_im[(hc+1)*fft_size+best_k] : 0.0;
    res.index = real'(hc);
    if (c0 > 0.0) begin
      ratio = ((cm_re - cp_re) * cell_re[hc*fft_size+best_k] +
               (cm_im - cp_im) * cell_im[hc*fft_size+best_k]) / (2.0 * c0);
      res.index -= 2.0 * $atan(ratio) / bdg_dsp::pi();
    end
    if (res.index < 0.0) res.index = 0.0;

    // Frequency by parabola on the pair cells, skipped at the bin limit
    delta = 0.0;
    if (res.bin > -bin_limit && res.bin < bin_limit && left - 2.0 * best + right != 0.0)
      delta = 0.5 * (left - right) / (left - 2.0 * best + right);
    res.freq = (real'(res.bin) + delta) / real'(fft_size * seg_len);
    res.phase = $atan2(cell_im[hc*fft_size+best_k], cell_re[hc*fft_size+best_k]) /
        (2.0 * bdg_dsp::pi());
    res.amplitude = $sqrt(best) / real'(preamble_len);
  endfunction

endclass

// Carrier unit of a PM burst over the on-time chips: per-chip derotation, carrier arm C and
// data arm D of each symbol, the residual-carrier loop on C, and the chip grouping. The output
// symbol is D turned by -90 degrees, so the inherited SNR and LLR helpers apply unchanged.
class bdg_pm_track_model extends bdg_track_model;

  int sc_cycles = 1;

  // The inherited preamble gains apply over the preamble and the tracking gains after it
  // Chip grouping: the two preamble choices and their total, and one entry per unique word
  int pre_offset;
  int pre_first;
  int pre_second;
  bit pre_half_turn;
  real first_re[5];
  real first_im[5];

  // Carrier check over the first 64 symbols, data sign, and the lock test on the carrier arm
  localparam int CHECK_SYMBOLS = 64;
  real check_re;
  real check_im;
  bit data_sign;
  int lock_threshold = 0;
  bit locked;
  real lock_ratio;
  int lock_tests;
  int uw_offset[$];
  real carrier_amp;

  // Carrier detector gain per radian, the programmed abs(a) of the carrier arm in the model's
  // units (2N chips on the 12-bit scale), over the preamble and after it
  real carrier_kd_pre = 0.0;
  real carrier_kd_trk = 0.0;
  int loop_delay = 8;

  // Chip timing: noise bandwidth per chip, and the data arm's share of the on-time power in dB
  // (against the carrier and the noise), which sets the detector gain
  real tim_bn = 0.002;
  real data_share_db = 0.0;

  // On-time chips from the start position, one per chip, and their derotated values
  real chip_re[];
  real chip_im[];
  real rot_re[];
  real rot_im[];
  bit turned[];

  // Chip timing by the shared loop, data-aided over the preamble's chips. Through the
  // fundamental the detector's mean is A^2 sin(pi tau) for tau samples, a gain of pi per sample
  // on the normalized detector. The loop delay is 8 chips.
  function void chip_samples(bdg_cvec x, real start_pos, int chips, real known[],
                             int preamble_symbols);
    real pattern[];
    pattern = new[2 * sc_cycles * preamble_symbols];
    foreach (pattern[c])
    pattern[c] = (c % 2 == 0) ? known[c/(2*sc_cycles)] : -known[c/(2*sc_cycles)];
    timing = new();
    timing.kd = bdg_dsp::pi();
    timing.delay = 8;
    timing.set_bandwidth(tim_bn, data_share_db);
    timing.run(x, start_pos, chips, pattern);
    chip_re = timing.on_re;
    chip_im = timing.on_im;
  endfunction

  // Data arm of len chips from chip first, turned by -90 degrees; chips off the stream count 0.
  // The preamble searches see every chip as derotated without the carrier check's half turn.
  function void data_arm(int first, int len, bit unturned, output real re, output real im);
    real dr;
    real di;
    real sign;
    dr = 0.0;
    di = 0.0;
    for (int i = 0; i < len; i++) begin
      if (first + i < 0 || first + i >= rot_re.size()) continue;
      sign = (unturned && turned[first+i]) ? -1.0 : 1.0;
      if (i % 2 != 0) sign = -sign;
      dr += sign * rot_re[first+i];
      di += sign * rot_im[first+i];
    end
    re = di;
    im = -dr;
  endfunction

  // Correlation M_r of the data arms at offset r with the known signs over symbols from to to
  function void group_corr(int sym_first[], int from, int to, real known[], int known_from, int r,
                           bit unturned, output real mr, output real mi);
    real re;
    real im;
    mr = 0.0;
    mi = 0.0;
    for (int k = from; k <= to; k++) begin
      data_arm(sym_first[k] + r, 2 * sc_cycles, unturned, re, im);
      mr += known[known_from+k-from] * re;
      mi += known[known_from+k-from] * im;
    end
  endfunction

  // Grouping search over symbols from to to: the offset r whose data arms correlate best with
  // the known signs, ties to the earlier of 0, -1, +1, -2, +2. The preamble scores by
  // |Re M| + |Im M|, because the carrier can still be half a turn off, and a unique word by the
  // signed Re M, which keeps an odd offset (a negated data arm) from winning on magnitude.
  function int group_search(int sym_first[], int from, int to, real known[], int known_from,
                            int reach, bit use_sign, output real best_re);
    int  order  [5];
    int  r;
    int  best_r;
    real best;
    real mr;
    real mi;
    real q;
    order   = '{0, -1, 1, -2, 2};
    best_r  = 0;
    best_re = 0.0;
    for (int o = 0; o < 2 * reach + 1; o++) begin
      r = order[o];
      group_corr(sym_first, from, to, known, known_from, r, 0, mr, mi);
      q = use_sign ? mr : bdg_dsp::abs_real(mr) + bdg_dsp::abs_real(mi);
      if (o == 0 || q > best) begin
        best    = q;
        best_r  = r;
        best_re = mr;
      end
    end
    return best_r;
  endfunction

  // First preamble search over symbols 1 to P2 - 3 on acquisition's grouping, keeping M_r of
  // every offset for the second search
  function int first_search(int sym_first[], int last, real known[], int reach,
                            output real best_re);
    int  order  [5];
    int  r;
    int  best_r;
    real best;
    real q;
    order  = '{0, -1, 1, -2, 2};
    best_r = 0;
    best   = 0.0;
    for (int o = 0; o < 2 * reach + 1; o++) begin
      r = order[o];
      group_corr(sym_first, 1, last, known, 1, r, 1, first_re[r+2], first_im[r+2]);
      q = bdg_dsp::abs_real(first_re[r+2]) + bdg_dsp::abs_real(first_im[r+2]);
      if (o == 0 || q > best) begin
        best    = q;
        best_r  = r;
        best_re = first_re[r+2];
      end
    end
    return best_r;
  endfunction

  // Second preamble search on the new grouping over symbols from to to, with the first search's
  // M at the same chip position added (W_r), over the offsets whose total stays within reach
  function int second_search(int sym_first[], int from, int to, real known[], int reach, int r1,
                             output real best_re);
    int  order  [5];
    int  r;
    int  best_r;
    bit  found;
    real best;
    real mr;
    real mi;
    real q;
    order   = '{0, -1, 1, -2, 2};
    best_r  = 0;
    best_re = 0.0;
    best    = 0.0;
    found   = 0;
    for (int o = 0; o < 2 * reach + 1; o++) begin
      r = order[o];
      if (r + r1 > reach || r + r1 < -reach) continue;
      group_corr(sym_first, from, to, known, from, r, 1, mr, mi);
      mr += first_re[r+r1+2];
      mi += first_im[r+r1+2];
      q = bdg_dsp::abs_real(mr) + bdg_dsp::abs_real(mi);
      if (!found || q > best) begin
        best    = q;
        best_r  = r;
        best_re = mr;
        found   = 1;
      end
    end
    return best_r;
  endfunction

  // count symbols; freq in cycles per chip and phase in cycles are the data arm's from
  // acquisition, so the carrier starts a quarter turn behind. known[] holds the preamble's
  // signs, uw_at the first symbol of each unique word and uw the unique word's signs.
  // The carrier check's half turn is applied to the NCO at symbol 64 at once, where the unit
  // flags symbols 64 to 71 instead; both leave the same symbols and errors.
  function void run_pm(bdg_cvec x, real start_pos, real freq, real phase, int count, real known[],
                       int preamble_symbols, int uw_at[$], real uw[]);
    int chips_per_symbol;
    int chips;
    int boundary;
    int len;
    int r;
    int uw_next;
    int reach;
    int sym_first[];
    int window_end;
    real theta;
    real f_sym;
    real r_int;
    real cr;
    real ci;
    real err;
    real applied;
    real corr;
    real amp_sum;
    real lock_re;
    real lock_level;

    if (carrier_kd_pre <= 0.0 || carrier_kd_trk <= 0.0)
      $fatal(1, "PM carrier model: detector gains not set");
    chips_per_symbol = 2 * sc_cycles;
    chips = count * chips_per_symbol + 4 * chips_per_symbol;
    chip_samples(x, start_pos, chips, known, preamble_symbols);
    rot_re = new[chips];
    rot_im = new[chips];
    turned = new[chips];
    foreach (rot_re[c]) begin
      rot_re[c] = 0.0;
      rot_im[c] = 0.0;
      turned[c] = 0;
    end
    sym_re = new[count];
    sym_im = new[count];
    phase_err = new[count];
    theta_hist = new[count];
    sym_first = new[count];
    uw_offset.delete();

    theta = 2.0 * bdg_dsp::pi() * (phase - 0.25);
    f_sym = 2.0 * bdg_dsp::pi() * freq * real'(chips_per_symbol);
    r_int = 0.0;
    slips = 0;
    pre_offset = 0;
    pre_first = 0;
    pre_second = 0;
    pre_half_turn = 0;
    data_sign = 0;
    check_re = 0.0;
    check_im = 0.0;
    locked = 0;
    lock_tests = 0;
    window_end = -1;
    reach = (sc_cycles == 1) ? 1 : 2;
    boundary = 0;
    uw_next = 0;
    amp_sum = 0.0;

    for (int k = 0; k < count; k++) begin
      len = chips_per_symbol;

      // Carrier check on the carrier arm of symbols 0 to 63
      if (k == CHECK_SYMBOLS) begin
        pre_half_turn = check_re < 0.0;
        if (pre_half_turn) theta += bdg_dsp::pi();
      end

      // Preamble searches, before symbol P2 - 1 and before symbol P - 1, each regrouping it and
      // setting the data sign from its correlation against the carrier check
      if (k == preamble_symbols / 2 - 1) begin
        pre_first = first_search(sym_first, preamble_symbols / 2 - 3, known, reach, corr);
        data_sign = (corr >= 0.0) != (check_re >= 0.0);
        len += pre_first;
      end
      if (k == preamble_symbols - 1) begin
        pre_second = second_search(sym_first, preamble_symbols / 2 + 1, preamble_symbols - 3, known,
                                   reach, pre_first, corr);
        data_sign = (corr >= 0.0) != (check_re >= 0.0);
        pre_offset = pre_first + pre_second;
        len += pre_second;
      end

      // Unique-word search before the word's last symbol; a regrouping is a slip
      if (uw_next < uw_at.size() && k == uw_at[uw_next] + UW_SYMBOLS - 1) begin
        r = group_search(sym_first, uw_at[uw_next], uw_at[uw_next] + UW_SYMBOLS - 3, uw, 0, 1, 1,
                         corr);
        uw_offset.push_back(r);
        if (r != 0) slips++;
        data_sign = 0;
        len += r;
        uw_next++;
      end

      // Derotate the symbol's chips, the NCO stepping once per chip
      sym_first[k] = boundary;
      for (int c = boundary; c < boundary + len && c < chips; c++) begin
        if (c >= 0) begin
          rot_re[c] = chip_re[c] * $cos(theta) + chip_im[c] * $sin(theta);
          rot_im[c] = chip_im[c] * $cos(theta) - chip_re[c] * $sin(theta);
          turned[c] = pre_half_turn && k >= CHECK_SYMBOLS;
        end
        theta += f_sym / real'(chips_per_symbol);
      end

      // Carrier arm and its loop, once per symbol
      cr = 0.0;
      ci = 0.0;
      for (int c = boundary; c < boundary + len && c < chips; c++)
      if (c >= 0) begin
        cr += rot_re[c];
        ci += rot_im[c];
      end
      if (k < CHECK_SYMBOLS) begin
        check_re += cr;
        check_im += ci;
        err = (cr < 0.0) ? -ci : ci;
      end else err = ci;
      err /= (k < preamble_symbols) ? carrier_kd_pre : carrier_kd_trk;
      amp_sum += $sqrt(cr * cr + ci * ci);
      phase_err[k]  = err;
      theta_hist[k] = theta;

      // Lock windows: the first 64 header symbols and the first 64 payload symbols of each
      // codeword
      if (k == preamble_symbols || (uw_next > 0 && k == uw_at[uw_next-1] + UW_SYMBOLS)) begin
        window_end = k + 63;
        lock_re = 0.0;
        lock_level = 0.0;
      end
      if (window_end >= 0) begin
        lock_re += cr;
        lock_level += bdg_dsp::abs_real(cr) + bdg_dsp::abs_real(ci);
        if (k == window_end) begin
          locked = 256.0 * lock_re >= real'(lock_threshold) * lock_level;
          lock_ratio = 256.0 * lock_re / lock_level;
          lock_tests++;
          window_end = -1;
        end
      end

      // Loop update at the next symbol's first chip, from the error and gain set of the
      // symbol loop_delay - 1 before that
      if (k + 1 >= loop_delay) begin
        applied = phase_err[k+1-loop_delay];
        if (k + 1 - loop_delay < preamble_symbols) begin
          f_sym += pre_k2 * applied;
          theta += pre_k1 * applied;
        end else begin
          r_int += pll_k3 * applied;
          f_sym += pll_k2 * applied + r_int;
          theta += pll_k1 * applied;
        end
      end
      data_arm(boundary, len, 0, sym_re[k], sym_im[k]);
      if (data_sign) begin
        sym_re[k] = -sym_re[k];
        sym_im[k] = -sym_im[k];
      end
      boundary += len;
    end
    carrier_amp = amp_sum / real'(count);
  endfunction

  // Demapper's preamble estimate of a PM burst on the complex amplitude over symbols first to
  // last - 1, which a carrier phase error steady over the window does not lower
  function void pm_preamble_estimate(real known[], int first, int last);
    real s1i;
    real s1q;
    real s2;
    real m;
    real n;
    s1i = 0.0;
    s1q = 0.0;
    s2  = 0.0;
    for (int k = first; k < last; k++) begin
      s1i += known[k] * sym_re[k];
      s1q += known[k] * sym_im[k];
      s2 += sym_re[k] * sym_re[k] + sym_im[k] * sym_im[k];
    end
    n = real'(last - first);
    m = s1i * s1i + s1q * s1q;
    signal_amp = (m > s2) ? $sqrt((m - s2) / (n * (n - 1.0))) : 0.0;
    noise_var = (n * s2 - m) / (n * (n - 1.0));
  endfunction

endclass
