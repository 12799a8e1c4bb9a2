// Floating-point receive chain of PM bursts: chip search, chip timing, carrier and data arms

// Acquisition in chips. The lanes correlate against the chip pattern, so preamble_len, seg_len
// and win_sym count chips here. Two hypotheses half a chip apart are in quadrature on the
// subcarrier's fundamental, so the detector takes the sum of a cell and the cell half a chip
// earlier, and the fraction comes from the signed neighbours of the stronger cell.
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
    return power_at(h, k) + ((h > 0) ? power_at(h - 1, k) : 0.0);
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
    int best_h;
    int best_k;
    int h0;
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

    // Pair detector and CFAR over the bins searched
    best   = -1.0;
    best_h = 0;
    best_k = 0;
    total  = 0.0;
    cells  = 0;
    for (int h = 0; h < hyp_count; h++)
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
    neigh = best;
    if (best_h > 0) neigh += grid[(best_h-1)*fft_size+best_k];
    if (best_h < hyp_count - 1) neigh += grid[(best_h+1)*fft_size+best_k];
    neigh += grid[best_h*fft_size+(best_k+1)%fft_size];
    neigh += grid[best_h*fft_size+(best_k+fft_size-1)%fft_size];
    res.peak = best;
    res.noise_sum = total - neigh;
    res.cells = real'(cells);
    res.detect = (best * real'(cells) > alpha * res.noise_sum);
    res.bin = bin_of(best_k);

    // Stronger cell of the pair, then the fraction from its signed neighbours, in chips
    h0 = best_h;
    if (best_h > 0 && power_at(best_h - 1, best_k) > power_at(best_h, best_k)) h0 = best_h - 1;
    res.hyp = h0;
    res.index = real'(h0);
    c0 = power_at(h0, best_k);
    if (h0 > 0 && h0 < hyp_count - 1 && c0 > 0.0) begin
      ratio = ((cell_re[(h0+1)*fft_size+best_k] - cell_re[(h0-1)*fft_size+best_k]) *
               cell_re[h0*fft_size+best_k] +
               (cell_im[(h0+1)*fft_size+best_k] - cell_im[(h0-1)*fft_size+best_k]) *
               cell_im[h0*fft_size+best_k]) / (2.0 * c0);
      res.index += 2.0 * $atan(ratio) / bdg_dsp::pi();
    end

    // Frequency by parabola on the stronger cell's row
    left  = power_at(h0, (best_k + fft_size - 1) % fft_size);
    right = power_at(h0, (best_k + 1) % fft_size);
    delta = 0.0;
    if (res.bin > -bin_limit && res.bin < bin_limit && left - 2.0 * c0 + right != 0.0)
      delta = 0.5 * (left - right) / (left - 2.0 * c0 + right);
    res.freq = (real'(res.bin) + delta) / real'(fft_size * seg_len);
    res.phase = $atan2(cell_im[h0*fft_size+best_k], cell_re[h0*fft_size+best_k]) /
        (2.0 * bdg_dsp::pi());
    res.amplitude = $sqrt(c0) / real'(preamble_len);
  endfunction

endclass

// Carrier unit of a PM burst over the on-time chips: per-chip derotation, carrier arm C and
// data arm D of each symbol, the residual-carrier loop on C, and the chip grouping. The output
// symbol is D turned by -90 degrees, so the inherited SNR and LLR helpers apply unchanged.
class bdg_pm_track_model extends bdg_track_model;

  int sc_cycles = 1;
  int pre_search = 2;

  // Preamble loop gains per symbol; the inherited ones apply from the header on
  real pre_k1 = 0.06;
  real pre_k2 = 0.0007;

  // Chip grouping: offset chosen over the preamble, and one entry per unique word
  int pre_offset;
  int uw_offset[$];
  real carrier_amp;

  // Chip timing: noise bandwidth per chip, and the data arm's share of the on-time power in dB
  // (against the carrier and the noise), which sets the detector gain
  real tim_bn = 0.002;
  real data_share_db = 0.0;
  bdg_tb_timing_loop timing;

  // On-time chips from the start position, one per chip, and their derotated values
  real chip_re[];
  real chip_im[];
  real rot_re[];
  real rot_im[];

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

  // D of 2N chips from chip first, turned by -90 degrees; chips off the stream count as 0
  function void data_arm(int first, output real re, output real im);
    real dr;
    real di;
    dr = 0.0;
    di = 0.0;
    for (int i = 0; i < 2 * sc_cycles; i++) begin
      if (first + i < 0 || first + i >= rot_re.size()) continue;
      dr += (i % 2 == 0) ? rot_re[first+i] : -rot_re[first+i];
      di += (i % 2 == 0) ? rot_im[first+i] : -rot_im[first+i];
    end
    re = di;
    im = -dr;
  endfunction

  // Correlation of the real part of count symbols from chip first against known signs
  function real correlate(int first, real known[], int from, int count);
    real re;
    real im;
    real sum;
    sum = 0.0;
    for (int k = 0; k < count; k++) begin
      data_arm(first + 2 * sc_cycles * k, re, im);
      sum += re * known[from+k];
    end
    return sum;
  endfunction

  // count symbols; freq in cycles per chip and phase in cycles are the data arm's from
  // acquisition, so the carrier starts a quarter turn behind. known[] holds the preamble's
  // signs, uw_at the first symbol of each unique word and uw the unique word's signs.
  function void run_pm(bdg_cvec x, real start_pos, real freq, real phase, int count, real known[],
                       int preamble_symbols, int uw_at[$], real uw[]);
    int  chips_per_symbol;
    int  chips;
    int  boundary;
    int  next_rot;
    int  uw_next;
    int  best_g;
    real best;
    real corr;
    real theta;
    real f_sym;
    real r_int;
    real cr;
    real ci;
    real err;
    real amp_sum;

    chips_per_symbol = 2 * sc_cycles;
    chips = count * chips_per_symbol + 4 * chips_per_symbol;
    chip_samples(x, start_pos, chips, known, preamble_symbols);
    rot_re = new[chips];
    rot_im = new[chips];
    sym_re = new[count];
    sym_im = new[count];
    phase_err = new[count];
    theta_hist = new[count];
    uw_offset.delete();

    theta = 2.0 * bdg_dsp::pi() * (phase - 0.25);
    f_sym = 2.0 * bdg_dsp::pi() * freq * real'(chips_per_symbol);
    r_int = 0.0;
    slips = 0;
    pre_offset = 0;
    boundary = 0;
    next_rot = 0;
    uw_next = 0;
    amp_sum = 0.0;

    for (int k = 0; k < count; k++) begin
      // Derotate every chip up to two past this symbol, the NCO stepping once per chip
      while (next_rot < boundary + chips_per_symbol + 2 && next_rot < chips) begin
        rot_re[next_rot] = chip_re[next_rot] * $cos(theta) + chip_im[next_rot] * $sin(theta);
        rot_im[next_rot] = chip_im[next_rot] * $cos(theta) - chip_re[next_rot] * $sin(theta);
        theta += f_sym / real'(chips_per_symbol);
        next_rot++;
      end

      // Carrier arm and its loop, once per symbol
      cr = 0.0;
      ci = 0.0;
      for (int i = 0; i < chips_per_symbol; i++)
      if (boundary + i >= 0) begin
        cr += rot_re[boundary+i];
        ci += rot_im[boundary+i];
      end
      err = $atan2(ci, cr);
      amp_sum += $sqrt(cr * cr + ci * ci);
      phase_err[k]  = err;
      theta_hist[k] = theta;
      if (k < preamble_symbols) begin
        f_sym += pre_k2 * err;
        theta += pre_k1 * err;
      end else begin
        r_int += pll_k3 * err;
        f_sym += pll_k2 * err + r_int;
        theta += pll_k1 * err;
      end
      data_arm(boundary, sym_re[k], sym_im[k]);

      // Grouping over the preamble, before the header: the offset whose D correlates best with
      // the known symbols, and the preamble's symbols formed again on it
      if (k == preamble_symbols - 1) begin
        best   = -1.0e30;
        best_g = 0;
        for (int g = -pre_search; g <= pre_search; g++) begin
          corr = correlate(g, known, 0, preamble_symbols);
          if (corr > best) begin
            best   = corr;
            best_g = g;
          end
        end
        pre_offset = best_g;
        boundary += best_g;
        for (int j = 0; j < preamble_symbols; j++)
        data_arm(best_g + chips_per_symbol * j, sym_re[j], sym_im[j]);
      end

      // At the end of each unique word the same over -1, 0 and +1 chips; a move is a slip
      if (uw_next < uw_at.size() && k == uw_at[uw_next] + UW_SYMBOLS - 1) begin
        best   = -1.0e30;
        best_g = 0;
        for (int g = -1; g <= 1; g++) begin
          corr = correlate(boundary - chips_per_symbol * (UW_SYMBOLS - 1) + g, uw, 0, UW_SYMBOLS);
          if (corr > best) begin
            best   = corr;
            best_g = g;
          end
        end
        uw_offset.push_back(best_g);
        if (best_g != 0) slips++;
        boundary += best_g;
        uw_next++;
      end
      boundary += chips_per_symbol;
    end
    carrier_amp = amp_sum / real'(count);
  endfunction

endclass
