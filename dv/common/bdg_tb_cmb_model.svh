// Combiner reference: delay and fringe models, input side, back end, source decision, records

// Integer arithmetic the specification gives exactly
class bdg_cmb_fixed;

  static bit table_ready = 0;
  static int sine_table[257];

  // T - t0 as a signed 40-bit value
  static function logic signed [39:0] elapsed(logic [63:0] t, logic [63:0] t0);
    logic [63:0] diff;
    diff = t - t0;
    return $signed(diff[39:0]);
  endfunction

  // tau0 + floor(tau_rate x (T - t0) / 2^32), input samples x 2^16
  static function logic signed [31:0] tau_model(bdg_cmb_model_t m, logic [63:0] t);
    logic signed [127:0] rate;
    logic signed [127:0] dt;
    logic signed [127:0] product;
    rate = $signed(m.tau_rate);
    dt = elapsed(t, m.t0);
    product = (rate * dt) >>> 32;
    return $signed(m.tau0) + $signed(product[31:0]);
  endfunction

  // theta0 + floor(fringe x (T - t0) / 2^16) mod 2^32, cycles x 2^32
  static function logic [31:0] theta_model(bdg_cmb_model_t m, logic [63:0] t);
    logic signed [127:0] rate;
    logic signed [127:0] dt;
    logic signed [127:0] product;
    rate = $signed(m.fringe);
    dt = elapsed(t, m.t0);
    product = (rate * dt) >>> 16;
    return m.theta0 + product[31:0];
  endfunction

  static function real gain_value(bdg_gain_t g);
    return real'(g.mant) / $pow(2.0, real'(g.shift));
  endfunction

  static function longint sat(longint value, int bits);
    longint high;
    high = (longint'(1) << (bits - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  static function longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // floor(v / 2^s), and floor(v x 2^-s) for a negative s
  static function longint shift(longint value, int s);
    if (s >= 0) return value >>> s;
    return value <<< (-s);
  endfunction

  static function int iq_re(logic [31:0] word);
    return int'($signed(word[15:0]));
  endfunction

  static function int iq_im(logic [31:0] word);
    return int'($signed(word[31:16]));
  endfunction

  static function logic [31:0] pack_iq(longint re, longint im);
    return {16'(im), 16'(re)};
  endfunction

  // Cubic Lagrange in Horner form on six times the Farrow coefficients, mu in 2^-16
  static function int farrow(int xm1, int x0, int x1, int x2, int mu);
    longint k3;
    longint k2;
    longint k1;
    longint h2;
    longint h1;
    longint h0;
    k3 = -xm1 + 3 * x0 - 3 * x1 + x2;
    k2 = 3 * xm1 - 6 * x0 + 3 * x1;
    k1 = -2 * xm1 - 3 * x0 + 6 * x1 - x2;
    h2 = k2 + ((k3 * mu) >>> 16);
    h1 = k1 + ((h2 * mu) >>> 16);
    h0 = (h1 * mu) >>> 16;
    return int'(sat(x0 + ((h0 * 10923 + 32768) >>> 16), 16));
  endfunction

  // Angle of (re, im) in cycles x 2^16, rounded, as a signed 16-bit value
  static function longint angle_q16(real re, real im);
    longint q;
    q = longint'($floor($atan2(im, re) / (2.0 * bdg_dsp::pi()) * 65536.0 + 0.5));
    return longint'($signed(16'(q)));
  endfunction

  // Real cubic Lagrange through x(-1), x(0), x(1), x(2) at mu in [0, 1)
  static function real lagrange(real xm1, real x0, real x1, real x2, real mu);
    return bdg_tb_timing_loop::cubic(xm1, x0, x1, x2, mu);
  endfunction

  // Quarter-wave table of the front end's NCO
  static function int sine_at(int k);
    if (!table_ready) begin
      for (int i = 0; i <= 256; i++)
      sine_table[i] = int'(32767.0 * $sin(2.0 * bdg_dsp::pi() * real'(i) / 1024.0));
      table_ready = 1;
    end
    return sine_table[k];
  endfunction

  // Cosine and sine of 2 pi P / 2^32 at amplitude 32,767, first-order corrected
  static function void cos_sin(logic [31:0] p, output int c, output int s);
    int d;
    int e;
    longint s0;
    longint c0;
    longint a;
    d = sine_at(int'(p[29:22]));
    e = sine_at(256 - int'(p[29:22]));
    case (p[31:30])
      2'd0: begin
        s0 = d;
        c0 = e;
      end
      2'd1: begin
        s0 = e;
        c0 = -d;
      end
      2'd2: begin
        s0 = -d;
        c0 = -e;
      end
      default: begin
        s0 = -e;
        c0 = d;
      end
    endcase
    a = (longint'(p[21:9]) * 51472) >>> 16;
    s = int'(clamp((s0 * 1048576 + 524288 + c0 * a) >>> 20, -32767, 32767));
    c = int'(clamp((c0 * 1048576 + 524288 - 1 - s0 * a) >>> 20, -32767, 32767));
  endfunction

  // y x exp(-j 2 pi P / 2^32)
  static function logic [31:0] rotate(int yi, int yq, logic [31:0] p);
    int c;
    int s;
    longint bi;
    longint bq;
    cos_sin(p, c, s);
    bi = sat((longint'(yi) * c + longint'(yq) * s + 16384) >>> 15, 16);
    bq = sat((longint'(yq) * c - longint'(yi) * s + 16384) >>> 15, 16);
    return pack_iq(bi, bq);
  endfunction

  // Output to the capture ring for the window's source: A or B pass unchanged, the sum is
  // sat12(floor((w_a a + w_b b + 2^14) / 2^15)) per rail
  static function bdg_sample_t combine(bdg_sample_t a, bdg_sample_t b, bdg_cmb_source_e source,
                                       logic [15:0] w_a, logic [15:0] w_b);
    bdg_sample_t out;
    longint sum;
    case (source)
      CMB_SOURCE_B: out = b;
      CMB_SOURCE_SUM: begin
        sum   = longint'(w_a) * longint'(a.i) + longint'(w_b) * longint'(b.i);
        out.i = SAMPLE_W'(sat((sum + 16384) >>> 15, SAMPLE_W));
        sum   = longint'(w_a) * longint'(a.q) + longint'(w_b) * longint'(b.q);
        out.q = SAMPLE_W'(sat((sum + 16384) >>> 15, SAMPLE_W));
      end
      default: out = a;
    endcase
    return out;
  endfunction

  // freq_scale as fe output samples per clock, m x 2^-(12 + e)
  static function real freq_scale_value(logic [15:0] scale);
    return real'(scale[11:0]) / $pow(2.0, real'(12 + scale[15:12]));
  endfunction

  // The smallest exponent that keeps the mantissa of rate (fe samples per clock) below 4,096
  static function logic [15:0] freq_scale_word(real rate);
    int e;
    int m;
    e = 0;
    m = int'(rate * 4096.0);
    while (e < 15 && int'(rate * $pow(
        2.0, real'(13 + e)
    )) < 4096) begin
      e++;
      m = int'(rate * $pow(2.0, real'(12 + e)));
    end
    if (m > 4095) m = 4095;
    return {4'(e), 12'(m)};
  endfunction

endclass

// One pair the line gives the two front ends, for A beat index
class bdg_cmb_pair;
  longint index;
  longint unsigned clock;
  longint unsigned out_clock;
  logic [31:0] a_data;
  logic [31:0] b_data;
  bit a_zero;
  bit b_zero;
  logic signed [31:0] tau;
  logic [31:0] theta;
  longint p;
  int mu;

  function string sprint();
    return $sformatf(
        "beat %0d (clock %0d, out %0d): A %08h B %08h tau %08h theta %08h p %0d mu %0d",
        index,
        clock,
        out_clock,
        a_data,
        b_data,
        tau,
        theta,
        p,
        mu
    );
  endfunction
endclass

// Input side, clock by clock, as the combiner's input side page gives it: the lines written by
// their own beat counts, B aligned at the marks, A read at D and B at j - D + tau_c through the
// Farrow and the rotator, with the models, corrections, clamp and error pulses. The caller sets
// the clock's inputs in the fields below, calls step() with the clock's beats, and then finds
// the loop link's expected outputs of that clock in the *_out fields. Pairs wait in pairs[$]
// for the clock they leave in.
class bdg_cmb_in_model;

  int line_samples;
  int d_max;
  int latency = CMB_LATENCY;
  localparam int MarkWindow = 64;
  localparam int ModelLag = 6;
  localparam int RefillBeats = 8;

  // Inputs of the clock
  bit rst_n = 1;
  bit rx_rst_n = 1;
  bit enable = 0;
  logic [15:0] d_ref_reg = '0;
  bit model_load = 0;
  bdg_cmb_model_t model_in = '0;
  bit fe_open = 0;
  bit fe_close = 0;
  bit fe_cut = 0;
  bit update = 0;
  logic signed [31:0] tau_step = '0;
  logic signed [31:0] theta_step = '0;
  logic signed [31:0] freq_step = '0;

  // Expected loop link outputs of the clock
  bit aligned_out;
  bit align_err_out;
  bit delay_err_out;
  logic signed [31:0] tau_out;
  logic [31:0] theta_out;
  logic signed [31:0] freq_corr_out;

  // Models and corrections
  bdg_cmb_model_t model;
  logic signed [31:0] tau_corr;
  logic signed [31:0] freq_corr;
  logic [47:0] phase_corr;
  logic signed [31:0] tau_history[$];
  logic [31:0] theta_history[$];
  logic signed [31:0] tau_c_last;
  logic [31:0] theta_used_last;

  // Lines, counts and alignment
  logic [31:0] line_a[];
  logic [31:0] line_b[];
  longint wa;
  longint nb;
  longint off;
  bit aligned;
  int d;
  bit window_open;

  // Pending marks, one per port
  bit pend_a;
  longint pend_a_clock;
  longint pend_a_index;
  bit pend_b;
  longint pend_b_clock;
  longint pend_b_index;

  // Refill after jumps
  bit have_beat;
  int d_last;
  longint p_last;
  bit b_gap;
  int a_zero_left;
  int b_zero_left;

  // Pulses found in this clock, seen on the link in the next
  bit align_err_next;
  bit delay_err_next;

  // Results
  bdg_cmb_pair pairs[$];
  int align_errors;
  int delay_errors;
  int alignments;
  int beats_zero_b;
  longint unsigned now;
  string last_error;
  bit debug = 0;

  function new(int line_samples = 16384);
    this.line_samples = line_samples;
    d_max = line_samples - 128;
    line_a = new[line_samples];
    line_b = new[line_samples];
    full_reset();
  endfunction

  function void full_reset();
    model = '0;
    rx_clear();
    tau_history.delete();
    theta_history.delete();
    repeat (ModelLag) begin
      tau_history.push_back('0);
      theta_history.push_back('0);
    end
    tau_c_last = '0;
    theta_used_last = '0;
    d = 0;
  endfunction

  function void rx_clear();
    wa = 0;
    nb = 0;
    off = 0;
    aligned = 0;
    window_open = 0;
    pend_a = 0;
    pend_b = 0;
    have_beat = 0;
    b_gap = 1;
    a_zero_left = 0;
    b_zero_left = 0;
    align_err_next = 0;
    delay_err_next = 0;
    tau_corr = '0;
    freq_corr = '0;
    phase_corr = '0;
  endfunction

  function int slot_of(longint index);
    longint mask;
    mask = longint'(line_samples - 1);
    return int'(index & mask);
  endfunction

  // B sample of A index i is in the line for a read in this clock
  function bit in_line(longint i);
    longint wb;
    wb = nb + off;
    return i - off >= 0 && i < wb && i >= wb - longint'(line_samples - 32);
  endfunction

  function int tap(longint i, bit imag);
    logic [31:0] word;
    word = line_b[slot_of(i-off)];
    return imag ? bdg_cmb_fixed::iq_im(word) : bdg_cmb_fixed::iq_re(word);
  endfunction

  function void found_error(string reason);
    align_err_next = 1;
    last_error = reason;
    if (debug) $display("line model: alignment error in clock %0d: %s", now, reason);
  endfunction

  // One pair of marks: aligns an unaligned B, else must agree with the offset
  function void pair_marks(longint ja, longint n, inout bit align_now, inout longint off_new);
    if (!aligned) begin
      if (!align_now) begin
        align_now = 1;
        off_new   = ja - n;
      end
    end else if (ja != n + off)
      found_error($sformatf("marks on A %0d and B %0d (A index %0d)", ja, n, n + off));
  endfunction

  function void step(logic [63:0] t, bit a_valid, logic [31:0] a_data, bit a_user, bit b_valid,
                     logic [31:0] b_data, bit b_user);
    logic signed [31:0] tau_now;
    logic [31:0] theta_now;
    logic signed [31:0] tau_lag;
    logic [31:0] theta_lag;
    logic signed [31:0] tau_c;
    longint low;
    longint high;
    longint j;
    longint n;
    longint q;
    bdg_cmb_pair pr;
    bit a_mark;
    bit b_mark;
    bit align_now;
    longint off_new;
    int xm1;
    int x0;
    int x1;
    int x2;
    int yi;
    int yq;

    now = t;
    if (!rst_n) model = '0;

    // Link outputs from the state the last clock left
    aligned_out = aligned && rx_rst_n;
    align_err_out = align_err_next && rx_rst_n;
    delay_err_out = delay_err_next && rx_rst_n;
    align_err_next = 0;
    delay_err_next = 0;
    tau_out = tau_c_last;
    theta_out = theta_used_last;
    freq_corr_out = freq_corr;

    // Effective values of this clock and those of six clocks back
    tau_now = bdg_cmb_fixed::tau_model(model, t) + tau_corr;
    theta_now = bdg_cmb_fixed::theta_model(model, t) + 32'(phase_corr >> 16);
    tau_history.push_back(tau_now);
    theta_history.push_back(theta_now);
    tau_lag = tau_history.pop_front();
    theta_lag = theta_history.pop_front();
    low = (longint'(d) - longint'(d_max)) * 65536;
    high = (longint'(d) - 2) * 65536 + 65535;
    tau_c = 32'(bdg_cmb_fixed::clamp(longint'(tau_lag), low, high));
    tau_c_last = tau_c;
    theta_used_last = theta_lag;

    if (!rx_rst_n) begin
      while (pairs.size() > 0 && pairs[$].out_clock >= t) void'(pairs.pop_back());
      rx_clear();
      if (model_load) model = model_in;
      d = (int'(d_ref_reg) < d_max) ? int'(d_ref_reg) : d_max;
      return;
    end

    // Writes, B's beat counting as written for this clock's read
    j = wa;
    n = nb;
    if (debug && a_valid && a_user) $display("line model: A mark in clock %0d on A %0d", t, wa);
    if (debug && b_valid && b_user) $display("line model: B mark in clock %0d on B %0d", t, nb);
    if (a_valid) begin
      line_a[slot_of(wa)] = a_data;
      wa++;
    end
    if (b_valid) begin
      line_b[slot_of(nb)] = b_data;
      nb++;
    end
    if (!aligned) b_gap = 1;

    // Read for A beat j
    if (a_valid) begin
      pr = new();
      pr.index = j;
      pr.clock = t;
      pr.out_clock = t + 64'(latency);
      pr.tau = tau_c;
      pr.theta = theta_lag;

      if (have_beat && (d - d_last > 1 || d - d_last < -1)) a_zero_left = RefillBeats;
      pr.a_zero = (j < d) || a_zero_left > 0;
      if (a_zero_left > 0) a_zero_left--;
      pr.a_data = pr.a_zero ? 32'h0 : line_a[slot_of(j-d)];

      if (tau_c != tau_lag && enable) begin
        delay_err_next = 1;
        delay_errors++;
      end
      q = (j - longint'(d)) * 65536 + longint'(tau_c);
      pr.p = q >>> 16;
      pr.mu = int'(q & 64'hFFFF);
      if (aligned && (!have_beat || b_gap || pr.p - p_last < 0 || pr.p - p_last > 2))
        b_zero_left = RefillBeats;
      pr.b_zero = !aligned || b_zero_left > 0 || !in_line(pr.p - 1) || !in_line(pr.p) ||
          !in_line(pr.p + 1) || !in_line(pr.p + 2);
      if (b_zero_left > 0) b_zero_left--;
      if (pr.b_zero) begin
        pr.b_data = 32'h0;
        beats_zero_b++;
      end else begin
        yi = bdg_cmb_fixed::farrow(tap(pr.p - 1, 0), tap(pr.p, 0), tap(pr.p + 1, 0),
                                   tap(pr.p + 2, 0), pr.mu);
        yq = bdg_cmb_fixed::farrow(tap(pr.p - 1, 1), tap(pr.p, 1), tap(pr.p + 1, 1),
                                   tap(pr.p + 2, 1), pr.mu);
        pr.b_data = bdg_cmb_fixed::rotate(yi, yq, theta_lag);
      end
      pairs.push_back(pr);
      have_beat = 1;
      d_last = d;
      p_last = pr.p;
      b_gap = !aligned;
    end

    // Marks: pairs with pending marks first, then with each other, then pending
    align_now = 0;
    off_new = 0;
    a_mark = a_valid && a_user && enable;
    b_mark = b_valid && b_user && enable;
    if (!enable) begin
      pend_a = 0;
      pend_b = 0;
    end
    if (b_mark && pend_a) begin
      pair_marks(pend_a_index, n, align_now, off_new);
      pend_a = 0;
      b_mark = 0;
    end
    if (a_mark && pend_b) begin
      pair_marks(j, pend_b_index, align_now, off_new);
      pend_b = 0;
      a_mark = 0;
    end
    if (a_mark && b_mark) begin
      pair_marks(j, n, align_now, off_new);
      a_mark = 0;
      b_mark = 0;
    end

    // A mark left while its port has one pending is ignored, or an error while aligned
    if (a_mark && pend_a) begin
      if (aligned) found_error("second A mark pending");
      a_mark = 0;
    end
    if (b_mark && pend_b) begin
      if (aligned) found_error("second B mark pending");
      b_mark = 0;
    end

    // A mark of clock m is pending up to clock m + 64
    if (pend_a && pend_a_clock + MarkWindow <= longint'(t)) begin
      if (aligned) found_error("A mark unpaired");
      pend_a = 0;
    end
    if (pend_b && pend_b_clock + MarkWindow <= longint'(t)) begin
      if (aligned) found_error("B mark unpaired");
      pend_b = 0;
    end
    if (aligned && (nb + off - wa > MarkWindow || nb + off - wa < -MarkWindow))
      found_error($sformatf("B index %0d against A's %0d", nb + off, wa));

    if (a_mark) begin
      pend_a = 1;
      pend_a_clock = t;
      pend_a_index = j;
    end
    if (b_mark) begin
      pend_b = 1;
      pend_b_clock = t;
      pend_b_index = n;
    end
    if (align_err_next) begin
      align_errors++;
      aligned = 0;
      pend_a  = 0;
      pend_b  = 0;
    end else if (align_now) begin
      aligned = 1;
      off = off_new;
      alignments++;
      if (debug) $display("line model: B aligned in clock %0d with offset %0d", t, off);
    end
    if (!enable) aligned = 0;

    // End of the clock: corrections, model set, D and the window state
    if (model_load) begin
      tau_corr = '0;
      freq_corr = '0;
      phase_corr = '0;
      model = model_in;
    end else begin
      phase_corr = phase_corr + 48'($signed(freq_corr)) +
          (update ? 48'($signed(theta_step)) << 16 : 48'h0);
      if (update) begin
        tau_corr  = tau_corr + tau_step;
        freq_corr = freq_corr + freq_step;
      end
    end
    if (!window_open || fe_close || fe_cut) d = (int'(d_ref_reg) < d_max) ? int'(d_ref_reg) : d_max;
    if (fe_open) window_open = 1;
    else if (fe_close || fe_cut) window_open = 0;
  endfunction

  // The next pair due in clock t, or null
  function bdg_cmb_pair pop_due(longint unsigned t);
    if (pairs.size() == 0 || pairs[0].out_clock != t) return null;
    return pairs.pop_front();
  endfunction

endclass

// Result of one block of the back end
class bdg_cmb_block;
  int number;
  longint n_sum;
  longint s_re;
  longint s_im;
  longint pa;
  longint pb;
  longint power_a;
  longint power_b;
  longint nc;
  longint nref;
  real p;
  real f;
  real d;
  int p_q16;
  int f_q16;
  int d_q15;
  bit signal;
  bit good;
  bit locked;
  bit lock_event;
  bit unlock_event;
  longint theta_step;
  longint freq_step;
  longint tau_step;
endclass

// Back end as its page gives it: exact sums over the counted pairs, then the CORDIC results in
// floating point (the page bounds the CORDIC within 2^-13 cycles, so p, f, d and the steps
// derived from them carry that tolerance), the lock test, the loop steps, and the lock state.
class bdg_cmb_be_model;

  int ks_log2 = 8;
  int kb_log2 = 4;
  bdg_gain_t kp;
  bdg_gain_t ki;
  bdg_gain_t fk;
  bdg_gain_t dk;
  int lock_mag;
  int lock_phase;
  int lock_count;
  int unlock_count;
  int decim = 1;
  logic [15:0] freq_scale = 16'h1000;

  // Sums of the sub-block and the block
  longint r0_re;
  longint r0_im;
  longint rp_re;
  longint rp_im;
  longint rm_re;
  longint rm_im;
  int in_sub;
  int sub;
  longint prev_a_re;
  longint prev_a_im;
  longint prev_b_re;
  longint prev_b_im;
  longint sum_pa;
  longint sum_pb;
  longint sum_n;
  longint sum_s_re;
  longint sum_s_im;
  real mp;
  real mm;
  longint x_re;
  longint x_im;
  longint last_r0_re;
  longint last_r0_im;
  longint phi;
  longint delta;
  longint phi_sum;
  real c_re;
  real c_im;

  // Lock state
  bit locked;
  int good_run;
  int bad_run;
  int blocks;
  int discards;
  bdg_cmb_block last;

  function new();
    reset();
  endfunction

  function void set_cfg(bdg_cmb_cfg_t cfg);
    ks_log2 = cfg.ks_log2;
    kb_log2 = cfg.kb_log2;
    kp = cfg.phase_kp;
    ki = cfg.phase_ki;
    fk = cfg.freq_k;
    dk = cfg.delay_k;
    lock_mag = cfg.lock_mag;
    lock_phase = cfg.lock_phase;
    lock_count = cfg.lock_count;
    unlock_count = cfg.unlock_count;
  endfunction

  function void set_profile(bdg_cmb_prof_t prof);
    decim = prof.decim;
    freq_scale = prof.freq_scale;
  endfunction

  // Receive reset
  function void reset();
    discard();
    locked   = 0;
    good_run = 0;
    bad_run  = 0;
    blocks   = 0;
    discards = 0;
  endfunction

  // The block in progress and its sums are dropped, and the previous pair is zero
  function void discard();
    clear_block();
    prev_a_re = 0;
    prev_a_im = 0;
    prev_b_re = 0;
    prev_b_im = 0;
    discards++;
  endfunction

  function void clear_block();
    clear_sub();
    sub = 0;
    sum_pa = 0;
    sum_pb = 0;
    sum_n = 0;
    sum_s_re = 0;
    sum_s_im = 0;
    mp = 0.0;
    mm = 0.0;
    x_re = 0;
    x_im = 0;
    phi = 0;
    delta = 0;
    phi_sum = 0;
    c_re = 0.0;
    c_im = 0.0;
  endfunction

  function void clear_sub();
    r0_re  = 0;
    r0_im  = 0;
    rp_re  = 0;
    rp_im  = 0;
    rm_re  = 0;
    rm_im  = 0;
    in_sub = 0;
  endfunction

  // Model load or enable low: lock state and runs cleared; returns 1 for an unlock event
  function bit clear_lock();
    bit was;
    was = locked;
    locked = 0;
    good_run = 0;
    bad_run = 0;
    return was;
  endfunction

  // A pair of the clock: only in-window pairs count, and only with the combiner enabled and
  // B aligned in that clock; an in-window pair that does not count discards the block
  function bdg_cmb_block take(bdg_sample_t a, bdg_sample_t b, bit in_win, bit enable, bit aligned);
    if (!in_win) return null;
    if (!enable || !aligned) begin
      discard();
      return null;
    end
    return pair(a, b);
  endfunction

  // A counted pair; returns the block it finishes, or null
  function bdg_cmb_block pair(bdg_sample_t a, bdg_sample_t b);
    longint ar;
    longint ai;
    longint br;
    longint bi;
    ar = a.i;
    ai = a.q;
    br = b.i;
    bi = b.q;
    r0_re += ar * br + ai * bi;
    r0_im += ai * br - ar * bi;
    rp_re += prev_a_re * br + prev_a_im * bi;
    rp_im += prev_a_im * br - prev_a_re * bi;
    rm_re += ar * prev_b_re + ai * prev_b_im;
    rm_im += ai * prev_b_re - ar * prev_b_im;
    sum_pa += ar * ar + ai * ai;
    sum_pb += br * br + bi * bi;
    prev_a_re = ar;
    prev_a_im = ai;
    prev_b_re = br;
    prev_b_im = bi;
    in_sub++;
    if (in_sub < (1 << ks_log2)) return null;
    return end_sub();
  endfunction

  function bdg_cmb_block end_sub();
    longint sr;
    longint si;
    longint pr;
    longint pi_;
    longint mr;
    longint mi;
    real turn;
    sr  = r0_re >>> ks_log2;
    si  = r0_im >>> ks_log2;
    pr  = rp_re >>> ks_log2;
    pi_ = rp_im >>> ks_log2;
    mr  = rm_re >>> ks_log2;
    mi  = rm_im >>> ks_log2;
    sum_n += sr * sr + si * si;
    mp += $sqrt(real'(pr) * real'(pr) + real'(pi_) * real'(pi_));
    mm += $sqrt(real'(mr) * real'(mr) + real'(mi) * real'(mi));
    sum_s_re += sr;
    sum_s_im += si;
    if (sub > 0) begin
      x_re += sr * last_r0_re + si * last_r0_im;
      x_im += si * last_r0_re - sr * last_r0_im;
      delta = bdg_cmb_fixed::angle_q16(real'(x_re), real'(x_im));
      phi   = phi + delta;
    end
    // The trend stays unwrapped, in 2^-16 cycles, and its sum refers p to the block's centre
    phi_sum += phi;
    turn = -2.0 * bdg_dsp::pi() * real'(phi) / 65536.0;
    c_re += real'(sr) * $cos(turn) - real'(si) * $sin(turn);
    c_im += real'(sr) * $sin(turn) + real'(si) * $cos(turn);
    last_r0_re = sr;
    last_r0_im = si;
    clear_sub();
    sub++;
    if (sub < (1 << kb_log2)) return null;
    return end_block();
  endfunction

  function bdg_cmb_block end_block();
    bdg_cmb_block r;
    real scale;
    longint m;
    int e;
    longint ep;
    longint ef;
    r = new();
    r.number = blocks;
    r.n_sum = sum_n;
    r.s_re = sum_s_re;
    r.s_im = sum_s_im;
    r.pa = sum_pa;
    r.pb = sum_pb;
    r.power_a = sum_pa >>> (ks_log2 + kb_log2);
    r.power_b = sum_pb >>> (ks_log2 + kb_log2);
    r.nc = sum_n >>> kb_log2;
    r.nref = (r.power_a * r.power_b) >>> ks_log2;
    r.p_q16 = int'($signed(16'(bdg_cmb_fixed::angle_q16(c_re, c_im) + (phi_sum >>> kb_log2))));
    r.p = real'(r.p_q16) / 65536.0;
    r.f_q16 = (kb_log2 > 0) ? int'(delta) : 0;
    r.f = real'(r.f_q16) / 65536.0;
    r.d = (mp + mm > 0.0) ? (mp - mm) / (mp + mm) : 0.0;
    r.d_q15 = int'(bdg_cmb_fixed::clamp(longint'($floor(r.d * 32768.0)), -32767, 32767));
    if (r.d < 0.0)
      r.d_q15 = -int'(bdg_cmb_fixed::clamp(longint'($floor(-r.d * 32768.0)), -32767, 32767));

    // Lock test
    r.signal = 256 * r.nc >= longint'(lock_mag) * r.nref && r.nref > 0;
    r.good   = r.signal && (r.p_q16 <= lock_phase && -r.p_q16 <= lock_phase);
    if (r.good) begin
      good_run++;
      bad_run = 0;
      if (!locked && good_run >= ((lock_count == 0) ? 1 : lock_count)) begin
        locked = 1;
        r.lock_event = 1;
      end
    end else begin
      bad_run++;
      good_run = 0;
      if (locked && bad_run >= ((unlock_count == 0) ? 1 : unlock_count)) begin
        locked = 0;
        r.unlock_event = 1;
      end
    end
    r.locked = locked;

    // Loop steps of a block with signal
    if (r.signal) begin
      m = freq_scale[11:0];
      e = freq_scale[15:12];
      ep = -r.p_q16;
      ef = -r.f_q16;
      r.theta_step = bdg_cmb_fixed::sat(bdg_cmb_fixed::shift(ep * kp.mant, kp.shift - 16), 32);
      r.freq_step = bdg_cmb_fixed::sat(
          bdg_cmb_fixed::shift(
              ep * ki.mant * m, e + ks_log2 + kb_log2 + ki.shift - 20
          ) + bdg_cmb_fixed::shift(
              ef * fk.mant * m, e + ks_log2 + fk.shift - 20
          ),
          32
      );
      r.tau_step = bdg_cmb_fixed::sat(
          bdg_cmb_fixed::shift(longint'(r.d_q15) * decim * dk.mant, dk.shift - 1), 32);
    end
    blocks++;
    last = r;
    clear_block();
    return r;
  endfunction

endclass

// Source decision at window open and the window's record
class bdg_cmb_window;
  logic [BURST_ID_W-1:0] burst_id;
  bdg_cmb_source_e asked;
  bdg_cmb_source_e used;
  bit enabled;
  bit aligned;
  bit locked;
  bit fallback;
  bit align_err;
  bit delay_err;
  logic signed [31:0] tau;
  logic [31:0] theta;

  // Disabled, every source gives A, with fallback unless A was asked. Enabled, A and B are
  // used as asked and the sum only while B is aligned and the combiner locked, else A with
  // fallback. Source value 3 is A without fallback.
  function void open(logic [BURST_ID_W-1:0] id, bdg_cmb_source_e source, bit enable, bit is_aligned,
                     bit is_locked);
    burst_id = id;
    asked = source;
    enabled = enable;
    aligned = is_aligned;
    locked = is_locked;
    align_err = 0;
    delay_err = 0;
    fallback = 0;
    used = CMB_SOURCE_A;
    if (source == CMB_SOURCE_B || source == CMB_SOURCE_SUM) begin
      if (!enable) fallback = 1;
      else if (source == CMB_SOURCE_B) used = CMB_SOURCE_B;
      else if (is_aligned && is_locked) used = CMB_SOURCE_SUM;
      else fallback = 1;
    end
  endfunction

  // Loop pulses from the clock after the open to the clock of the close
  function void note(bit align_pulse, bit delay_pulse);
    align_err |= align_pulse;
    delay_err |= delay_pulse;
  endfunction

  function void close(logic signed [31:0] tau_close, logic [31:0] theta_close);
    tau   = tau_close;
    theta = theta_close;
  endfunction

  // Words 0x40 to 0x4C of the status record
  function void words(output logic [31:0] w[4]);
    w[0] = {25'h0, aligned, delay_err, align_err, fallback, locked, 2'(used)};
    w[1] = tau;
    w[2] = theta;
    w[3] = '0;
  endfunction

  // Sample to the capture ring for one in-window pair of this window
  function bdg_sample_t output_sample(bdg_sample_t a, bdg_sample_t b, logic [15:0] w_a,
                                      logic [15:0] w_b);
    return bdg_cmb_fixed::combine(a, b, used, w_a, w_b);
  endfunction
endclass

// One clock of the back end's output link, as win carries it CMB_BE_LATENCY clocks later
class bdg_cmb_link;
  longint unsigned clock;
  bit valid;
  bdg_sample_t sample;
  bit sow;
  bit in_win;
  logic [BURST_ID_W-1:0] burst_id;
  bit eow;
  bit cut;
endclass

// Windows of the back end, clock by clock: the source decided at fe_ctl.open from the profile
// source latched at the latest fe_ctl.start, the sample sent on for each clock of win_a, the
// fallback event, and one record per open, finished at the window's end. The caller gives
// every clock's fe_ctl events, win_a and fe_b's sample, the settings, and the input side's
// loop outputs and the lock state of that clock.
class bdg_cmb_win_model;

  int be_latency = 3;

  bdg_cmb_source_e prof_source;
  bdg_cmb_window current;
  bit window_open;
  bit fallback_next;

  // Expected outputs: the link (in order, each with the clock it leaves in), the records in
  // push order, and the fallback event of this clock
  bdg_cmb_link links[$];
  bdg_cmb_window records[$];
  bit fallback_out;

  function new();
    reset();
  endfunction

  // Receive reset: the open window is forgotten and gets no record
  function void reset();
    prof_source = CMB_SOURCE_A;
    current = null;
    window_open = 0;
    fallback_next = 0;
    links.delete();
  endfunction

  function void step(longint unsigned t, bit start, bdg_cmb_prof_t cmb_prof, bit open,
                     logic [BURST_ID_W-1:0] open_id, bit close, bit close_cut, bdg_cmb_cfg_t cfg,
                     bit aligned, bit locked, bit align_pulse, bit delay_pulse,
                     logic signed [31:0] tau, logic [31:0] theta, bdg_cmb_link win_a,
                     bdg_sample_t b_sample);
    bdg_cmb_link l;

    fallback_out = fallback_next;
    fallback_next = 0;

    // The link: win_a's fields, in-window samples by the source of the window opened last
    // (before this clock: an open takes effect from the next clock)
    l = new();
    l.clock = t + 64'(be_latency);
    l.valid = win_a.valid;
    l.sow = win_a.sow;
    l.in_win = win_a.in_win;
    l.burst_id = win_a.burst_id;
    l.eow = win_a.eow;
    l.cut = win_a.cut;
    l.sample = win_a.sample;
    if (win_a.valid && win_a.in_win && current != null)
      l.sample = current.output_sample(win_a.sample, b_sample, cfg.w_a, cfg.w_b);
    links.push_back(l);

    // Errors count from the clock after the open to the clock of the close
    if (window_open) current.note(align_pulse, delay_pulse);
    if (start) prof_source = cmb_prof.source;

    // A close, or an open on an open window, ends the window with this clock's tau and theta
    if (window_open && (close || close_cut || open)) begin
      current.close(tau, theta);
      records.push_back(current);
      window_open = 0;
    end
    if (open) begin
      current = new();
      current.open(open_id, prof_source, cfg.enable, aligned, locked);
      window_open   = 1;
      fallback_next = current.fallback;
    end
  endfunction

endclass
