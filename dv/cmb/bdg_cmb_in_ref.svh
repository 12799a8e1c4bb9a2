// Reference of the combiner's input side, included in bdg_cmb_tb_pkg

// Input side in the exact arithmetic of its specification, with the loops frozen: the
// corrections only change at a model load or a reset. step() takes every clock.
class cmb_in_exact;
  int line_samples;
  int d_max;

  // Model set, corrections and the effective values of recent clocks
  bdg_cmb_model_t model;
  longint tau_corr;
  longint freq_corr;
  longint phase_corr;
  logic signed [31:0] tau_hist[$];
  logic [31:0] theta_hist[$];
  longint tau_c_hist[$];

  // Line, alignment and read state
  int d;
  int d_limit;
  bit window_open;
  bit enable_last;
  longint wa;
  longint wb;
  bit aligned;
  bit aligned_now;
  bit enable_now;
  longint off;
  bit a_pending;
  longint a_pending_at;
  longint a_pending_index;
  bit b_pending;
  longint b_pending_at;
  longint b_pending_index;
  logic [31:0] line_a[$];
  logic [31:0] line_b[$];
  int d_last;
  int a_quiet;
  int b_quiet;
  longint p_last;
  bit unaligned_since;
  bit err_next;
  bit delay_next;

  // Results: pairs with their due clock, and the event pulses of this clock
  longint pair_due[$];
  longint pair_index[$];
  logic [31:0] pair_a[$];
  logic [31:0] pair_b[$];
  bit pair_clamped[$];
  bit pair_blind[$];

  // With the loops running, the corrections are learnt from the status port (see learn()),
  // and the beats of the clock seven after an update cannot be predicted
  longint blind_at[$];
  bit align_err;
  bit delay_err;
  int align_errors;
  int delay_errors;
  int alignments;
  string last_error;
  int s_table[257];

  function new(int line_samples);
    this.line_samples = line_samples;
    d_max = line_samples - 128;
    for (int k = 0; k <= 256; k++) begin
      real value = 32767.0 * $sin(TWO_PI * real'(k) / 1024.0);
      s_table[k] = int'($floor(value + 0.5));
    end
    for (int k = 0; k < 16; k++) begin
      tau_hist.push_back(0);
      theta_hist.push_back(0);
      tau_c_hist.push_back(0);
    end
    full_reset();
  endfunction

  function void full_reset();
    model   = '0;
    d_limit = 0;
    rx_reset();
  endfunction

  // A clock with rx_rst_n low
  function void idle(logic [63:0] t, bit full, int d_ref);
    int next_d = full ? 0 : d_limit;
    effective(t);
    tau_c_hist.push_back(clamp_tau(tau_back(6)));
    void'(tau_c_hist.pop_front());
    rx_reset();
    d = next_d;
    d_limit = d_ref < d_max ? d_ref : d_max;
    if (full) model = '0;
  endfunction

  // State the receive reset clears
  function void rx_reset();
    tau_corr = 0;
    freq_corr = 0;
    phase_corr = 0;
    d = 0;
    window_open = 0;
    enable_last = 0;
    wa = 0;
    wb = 0;
    aligned = 0;
    aligned_now = 0;
    a_pending = 0;
    b_pending = 0;
    line_a.delete();
    line_b.delete();
    d_last = 0;
    a_quiet = 0;
    b_quiet = 0;
    p_last = 0;
    unaligned_since = 1;
    err_next = 0;
    delay_next = 0;
    align_err = 0;
    delay_err = 0;
    pair_due.delete();
    pair_index.delete();
    pair_a.delete();
    pair_b.delete();
    pair_clamped.delete();
    pair_blind.delete();
    blind_at.delete();
  endfunction

  function logic signed [31:0] tau_model(logic [63:0] t);
    return bdg_cmb_fixed::tau_model(model, t);
  endfunction

  function logic [31:0] theta_model(logic [63:0] t);
    return bdg_cmb_fixed::theta_model(model, t);
  endfunction

  // Effective values of this clock, kept for the six-clock lookups
  function void effective(logic [63:0] t);
    logic [47:0] phase = 48'(phase_corr);
    tau_hist.push_back(tau_model(t) + 32'(tau_corr));
    theta_hist.push_back(theta_model(t) + 32'(phase >> 16));
    if (tau_hist.size() > 16) begin
      void'(tau_hist.pop_front());
      void'(theta_hist.pop_front());
    end
  endfunction

  // Value of a clock some clocks back; the newest entry is this clock
  function logic signed [31:0] tau_back(int clocks);
    return tau_hist[tau_hist.size()-1-clocks];
  endfunction

  function logic [31:0] theta_back(int clocks);
    return theta_hist[theta_hist.size()-1-clocks];
  endfunction

  // Corrections learnt before the step of clock x from the status of that clock, which shows
  // tau and theta of clock x - 7, and freq_corr of clocks x - 7 and on. low is the low 16 bits
  // of phase_corr in clock x - 7, which the caller tracks from freq_corr alone. The history
  // entries of clock x - 6, which this clock's read uses, are rebuilt from them.
  function void learn(logic [63:0] t, logic signed [31:0] status_tau, logic [31:0] status_theta,
                      logic signed [31:0] freq_back7, longint low_back7);
    logic [31:0] tau_corr_back7 = status_tau - tau_model(t - 7);
    logic [31:0] high_back7 = status_theta - theta_model(t - 7);
    longint phase = longint'(high_back7) * 65536 + low_back7 + longint'(freq_back7);
    logic [47:0] phase_back6 = 48'(phase);
    tau_corr = longint'($signed(tau_corr_back7));
    tau_hist[tau_hist.size()-6] = tau_model(t - 6) + tau_corr_back7;
    theta_hist[theta_hist.size()-6] = theta_model(t - 6) + 32'(phase_back6 >> 16);
  endfunction

  // loop.tau and loop.theta of this clock, after its step
  function logic signed [31:0] loop_tau();
    return 32'(tau_c_hist[tau_c_hist.size()-2]);
  endfunction

  function logic [31:0] loop_theta();
    return theta_back(7);
  endfunction

  function longint clamp_tau(logic signed [31:0] tau);
    longint low = longint'(d - d_max) * 65536;
    longint high = longint'(d - 2) * 65536 + 65535;
    longint value = longint'(tau);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function void error(string reason);
    err_next   = 1;
    last_error = reason;
  endfunction

  function void pair_marks(longint ja, longint nb);
    if (!aligned) begin
      off = ja - nb;
      alignments++;
      aligned = 1;
    end else if (ja != nb + off) error("marks on different indices");
  endfunction

  function bit b_in_line(longint i);
    return i - off >= 0 && i < wb + off && i >= wb + off - longint'(line_samples - 32);
  endfunction

  function int b_rail(longint i, bit q);
    logic [31:0] word = line_b[i-off];
    return q ? int'($signed(word[31:16])) : int'($signed(word[15:0]));
  endfunction

  function int farrow(int xm1, int x0, int x1, int x2, longint mu);
    longint k3 = -xm1 + 3 * x0 - 3 * x1 + x2;
    longint k2 = 3 * xm1 - 6 * x0 + 3 * x1;
    longint k1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2;
    longint h2 = k2 + ((k3 * mu) >>> 16);
    longint h1 = k1 + ((h2 * mu) >>> 16);
    longint h0 = (h1 * mu) >>> 16;
    return sat(longint'(x0) + ((h0 * 10923 + 32768) >>> 16), 16);
  endfunction

  function logic [31:0] rotate(int yi, int yq, logic [31:0] phase);
    int k = int'(phase[29:22]);
    longint r = longint'(phase[21:9]);
    longint dv = s_table[k];
    longint ev = s_table[256-k];
    longint s0;
    longint c0;
    longint a;
    longint s;
    longint c;
    case (phase[31:30])
      2'd0: begin
        s0 = dv;
        c0 = ev;
      end
      2'd1: begin
        s0 = ev;
        c0 = -dv;
      end
      2'd2: begin
        s0 = -dv;
        c0 = -ev;
      end
      default: begin
        s0 = -ev;
        c0 = dv;
      end
    endcase
    a = (r * 51472) >>> 16;
    s = (s0 * 1048576 + 524288 + c0 * a) >>> 20;
    c = (c0 * 1048576 + 524288 - 1 - s0 * a) >>> 20;
    if (s > 32767) s = 32767;
    if (s < -32767) s = -32767;
    if (c > 32767) c = 32767;
    if (c < -32767) c = -32767;
    return pack_iq(
        sat((yi * c + yq * s + 16384) >>> 15, 16), sat((yq * c - yi * s + 16384) >>> 15, 16)
    );
  endfunction

  // One clock with rx_rst_n high. T is the time counter; the rest are this clock's inputs.
  function void step(logic [63:0] t, bit enable, int d_ref, bit open, bit close, bit close_cut,
                     bit load, bdg_cmb_model_t load_set, bit a_valid, logic [31:0] a_data,
                     bit a_user, bit b_valid, logic [31:0] b_data, bit b_user);
    bit a_mark;
    bit b_mark;
    longint ja;
    longint nb;
    longint tau_c;
    effective(t);
    enable_now = enable;
    align_err  = err_next;
    delay_err  = delay_next;
    err_next   = 0;
    delay_next = 0;
    if (!enable_last) begin
      if (aligned) unaligned_since = 1;
      aligned   = 0;
      a_pending = 0;
      b_pending = 0;
    end
    if (!aligned) unaligned_since = 1;
    aligned_now = aligned;

    // Beats and marks
    ja = wa;
    nb = wb;
    if (a_valid) begin
      line_a.push_back(a_data);
      wa++;
    end
    if (b_valid) begin
      line_b.push_back(b_data);
      wb++;
    end
    a_mark = enable && a_valid && a_user;
    b_mark = enable && b_valid && b_user;
    begin
      bit was_aligned = aligned;
      bit new_aligned = aligned;
      bit a_left = a_mark;
      bit b_left = b_mark;
      // Pending marks that run out at the end of this clock
      aligned = was_aligned;
      if (b_left && a_pending) begin
        pair_marks(a_pending_index, nb);
        a_pending = 0;
        b_left = 0;
      end
      if (a_left && b_pending) begin
        pair_marks(ja, b_pending_index);
        b_pending = 0;
        a_left = 0;
      end
      if (a_left && b_left) begin
        pair_marks(ja, nb);
        a_left = 0;
        b_left = 0;
      end
      new_aligned = aligned;
      aligned = was_aligned;
      if (a_left) begin
        if (!a_pending) begin
          a_pending = 1;
          a_pending_at = 0;
          a_pending_index = ja;
        end else if (aligned) error("A mark while one is pending");
      end
      if (b_left) begin
        if (!b_pending) begin
          b_pending = 1;
          b_pending_at = 0;
          b_pending_index = nb;
        end else if (aligned) error("B mark while one is pending");
      end
      if (a_pending && a_pending_at == 64) begin
        if (aligned) error("A mark unpaired");
        a_pending = 0;
      end
      if (b_pending && b_pending_at == 64) begin
        if (aligned) error("B mark unpaired");
        b_pending = 0;
      end
      if (aligned && (wb + off - wa > 64 || wb + off - wa < -64)) error("B index out of reach");

      // The read of this clock's A beat uses the alignment of this clock
      if (a_valid) read(ja, enable, t);

      if (err_next) begin
        align_errors++;
        new_aligned = 0;
        a_pending   = 0;
        b_pending   = 0;
      end
      aligned = new_aligned;
    end
    if (a_pending) a_pending_at++;
    if (b_pending) b_pending_at++;

    // Clamped tau of this clock, for the status
    tau_c_hist.push_back(clamp_tau(tau_back(6)));
    void'(tau_c_hist.pop_front());

    // End of the clock: D, window state, model set and corrections
    if (!window_open || close || close_cut) d = d_limit;
    d_limit = d_ref < d_max ? d_ref : d_max;
    if (open) window_open = 1;
    else if (close || close_cut) window_open = 0;
    if (load) begin
      model = load_set;
      tau_corr = 0;
      freq_corr = 0;
      phase_corr = 0;
    end else begin
      phase_corr = (phase_corr + freq_corr) & 48'hFFFF_FFFF_FFFF;
    end
    enable_last = enable;
  endfunction

  function void read(longint j, bit enable, logic [63:0] t);
    logic signed [31:0] tau = tau_back(6);
    logic [31:0] theta = theta_back(6);
    longint tau_c = clamp_tau(tau);
    longint q = (j - d) * 65536 + tau_c;
    longint p = q >>> 16;
    longint mu = q & 65535;
    logic [31:0] a_out = '0;
    logic [31:0] b_out = '0;
    bit taps = 1;

    // A and its jumps
    if (j > 0 && (d - d_last > 1 || d - d_last < -1)) a_quiet = 8;
    d_last = d;
    if (j >= d && a_quiet == 0) a_out = line_a[j-d];
    if (a_quiet > 0) a_quiet--;

    // B and its jumps
    if (tau_c != longint'(tau) && enable) begin
      delay_next = 1;
      delay_errors++;
    end
    if (aligned && (j == 0 || unaligned_since || p - p_last > 2 || p - p_last < 0)) b_quiet = 8;
    if (aligned) unaligned_since = 0;
    p_last = p;
    for (longint i = p - 1; i <= p + 2; i++) taps &= b_in_line(i);
    if (aligned && taps && b_quiet == 0) begin
      int yi = farrow(b_rail(p - 1, 0), b_rail(p, 0), b_rail(p + 1, 0), b_rail(p + 2, 0), mu);
      int yq = farrow(b_rail(p - 1, 1), b_rail(p, 1), b_rail(p + 1, 1), b_rail(p + 2, 1), mu);
      b_out = rotate(yi, yq, theta);
    end
    if (b_quiet > 0) b_quiet--;

    pair_due.push_back(longint'(t) + CMB_LATENCY);
    pair_index.push_back(j);
    pair_a.push_back(a_out);
    pair_b.push_back(b_out);
    pair_clamped.push_back(tau_c != longint'(tau));
    begin
      bit blind = 0;
      for (int k = blind_at.size() - 1; k >= 0; k--) begin
        if (blind_at[k] == longint'(t)) blind = 1;
        if (blind_at[k] <= longint'(t)) blind_at.delete(k);
      end
      pair_blind.push_back(blind);
    end
  endfunction
endclass
