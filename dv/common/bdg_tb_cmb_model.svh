// Combiner reference: delay and fringe models, input side, back end, source decision, records

// Integer arithmetic the specification gives exactly
class bdg_cmb_fixed;

  // T - t0 as a signed 40-bit value
  static function logic signed [39:0] elapsed(logic [63:0] t, logic [63:0] t0);
    logic [63:0] diff;
    diff = t - t0;
    return $signed(diff[39:0]);
  endfunction

  // tau0 + (tau_rate x (T - t0)) >> 32, input samples x 2^16, arithmetic shift
  static function logic signed [31:0] tau_model(bdg_cmb_model_t m, logic [63:0] t);
    logic signed [127:0] rate;
    logic signed [127:0] dt;
    logic signed [127:0] product;
    rate = $signed(m.tau_rate);
    dt = elapsed(t, m.t0);
    product = (rate * dt) >>> 32;
    return $signed(m.tau0) + $signed(product[31:0]);
  endfunction

  // theta0 + (fringe x (T - t0)) >> 16 mod 2^32, cycles x 2^32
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

  static function int sat(longint value, int bits);
    longint high;
    high = (longint'(1) << (bits - 1)) - 1;
    if (value > high) return int'(high);
    if (value < -high - 1) return int'(-high - 1);
    return int'(value);
  endfunction

  // floor((v + 2^(s-1)) / 2^s)
  static function longint round_shift(longint value, int s);
    if (s == 0) return value;
    return (value + (longint'(1) << (s - 1))) >>> s;
  endfunction

  static function logic [31:0] pack_iq(int re, int im);
    return {16'(im), 16'(re)};
  endfunction

  static function int iq_re(logic [31:0] word);
    return int'($signed(word[15:0]));
  endfunction

  static function int iq_im(logic [31:0] word);
    return int'($signed(word[31:16]));
  endfunction

  // Output to the capture ring for the window's source: A or B passes exactly, the sum is
  // round(w_a A + w_b B) with weights of 1.0 = 32768, saturated to the sample width
  static function bdg_sample_t combine(bdg_sample_t a, bdg_sample_t b, bdg_cmb_source_e source,
                                       logic [15:0] w_a, logic [15:0] w_b);
    bdg_sample_t out;
    longint sum;
    case (source)
      CMB_SOURCE_A: out = a;
      CMB_SOURCE_B: out = b;
      default: begin
        sum   = longint'(w_a) * longint'(a.i) + longint'(w_b) * longint'(b.i);
        out.i = SAMPLE_W'(sat(round_shift(sum, 15), SAMPLE_W));
        sum   = longint'(w_a) * longint'(a.q) + longint'(w_b) * longint'(b.q);
        out.q = SAMPLE_W'(sat(round_shift(sum, 15), SAMPLE_W));
      end
    endcase
    return out;
  endfunction

  // Cubic Lagrange through x(-1), x(0), x(1), x(2), at mu in [0, 1)
  static function real lagrange(real xm1, real x0, real x1, real x2, real mu);
    return bdg_tb_timing_loop::cubic(xm1, x0, x1, x2, mu);
  endfunction

endclass

// One pair the line gives the two front ends, for A beat index
class bdg_cmb_pair;
  longint index;
  longint unsigned clock;
  longint unsigned out_clock;
  int a_re;
  int a_im;
  real b_re;
  real b_im;
  bit b_ok;
  bit clamped;
  real b_pos;
  logic signed [31:0] tau;
  logic [31:0] theta;
endclass

// Alignment or delay event
class bdg_cmb_event;
  longint unsigned clock;
  bit align_err;
  bit delay_err;
  string reason;
endclass

// Input side: the two lines written by their own beat counts, B aligned to A at the marks,
// A read at D_ref and B at D_ref - tau through the cubic interpolator, B turned by -theta.
// step() takes one clock of both ports while the receive reset is high; settings changed
// before a step take effect in that clock.
class bdg_cmb_in_model;

  int line_samples = 16384;
  int latency = CMB_LATENCY;
  int mark_window = 64;
  int index_window = 64;

  // A beat in clock c uses T(c) - time_lag for both models
  int time_lag = 0;

  // A B sample written in clock c can be read by an A beat from clock c + b_lag on
  int b_lag = 0;

  // B's delay D_ref - tau must stay within these bounds, in input samples; a beat whose tau
  // falls outside is clamped to the nearest end and raises a delay error
  real delay_low = 2.0;
  real delay_high = 16384.0 - 2.0 - 64.0;

  // Use an ideal interpolator for B instead of the cubic; see interpolate()
  bit ideal = 0;

  // Settings
  bit enable;
  int d_ref;
  int d_ref_pending;
  bit d_ref_waiting;
  bit window_open;
  bdg_cmb_model_t model;

  // Loop corrections: tau in input samples x 2^16, theta in cycles x 2^48, frequency in cycles
  // per clock x 2^48
  longint tau_corr;
  longint theta_corr;
  longint freq_corr;

  // Line state
  logic [31:0] line_a[];
  longint tag_a[];
  logic [31:0] line_b[];
  longint tag_b[];
  int epoch_b[];
  longint unsigned clock_b[];
  longint a_index;
  longint b_index;
  bit aligned;
  int epoch;

  // Pending marks: clock and index (B's index is its beat count while unaligned)
  longint unsigned mark_a_clock[$];
  longint mark_a_index[$];
  longint unsigned mark_b_clock[$];
  longint mark_b_beat[$];

  // B beats held from an unaligned B mark until A's matching mark
  logic [31:0] held_b[$];
  longint unsigned held_clock[$];
  longint b_beat;

  // Results
  bdg_cmb_pair pairs[$];
  bdg_cmb_event events[$];
  bit keep_pairs = 1;
  int align_errors;
  int delay_errors;
  int alignments;
  longint unsigned now_clock;
  logic signed [31:0] last_tau;
  logic [31:0] last_theta;

  function new(int line_samples = 16384);
    this.line_samples = line_samples;
    delay_high = real'(line_samples) - 2.0 - real'(index_window);
    enable = 0;
    d_ref = 0;
    d_ref_waiting = 0;
    window_open = 0;
    model = '0;
    rx_reset();
  endfunction

  // Receive reset: line, alignment and loop corrections; the models keep running
  function void rx_reset();
    line_a  = new[line_samples];
    tag_a   = new[line_samples];
    line_b  = new[line_samples];
    tag_b   = new[line_samples];
    epoch_b = new[line_samples];
    clock_b = new[line_samples];
    foreach (tag_a[k]) begin
      tag_a[k]   = -1;
      tag_b[k]   = -1;
      epoch_b[k] = -1;
    end
    a_index = 0;
    b_index = 0;
    b_beat  = 0;
    epoch   = 0;
    aligned = 0;
    clear_marks();
    tau_corr = 0;
    theta_corr = 0;
    freq_corr = 0;
    window_open = 0;
  endfunction

  // Full reset also clears the model set and the settings
  function void full_reset();
    model = '0;
    enable = 0;
    d_ref = 0;
    d_ref_waiting = 0;
    rx_reset();
  endfunction

  function void clear_marks();
    mark_a_clock.delete();
    mark_a_index.delete();
    mark_b_clock.delete();
    mark_b_beat.delete();
    held_b.delete();
    held_clock.delete();
  endfunction

  function void set_enable(bit value);
    if (value != enable) begin
      aligned = 0;
      clear_marks();
    end
    enable = value;
  endfunction

  // A new D_ref waits for the open window to close
  function void set_d_ref(int value);
    if (window_open) begin
      d_ref_pending = value;
      d_ref_waiting = 1;
    end else d_ref = value;
  endfunction

  function void open_window();
    window_open = 1;
  endfunction

  function void close_window();
    window_open = 0;
    if (d_ref_waiting) d_ref = d_ref_pending;
    d_ref_waiting = 0;
  endfunction

  // The model set takes effect and the loop corrections restart from zero
  function void load(bdg_cmb_model_t m);
    model = m;
    tau_corr = 0;
    theta_corr = 0;
    freq_corr = 0;
  endfunction

  // A good block's loop step
  function void apply(longint tau_step, longint theta_step, longint freq_step);
    tau_corr += tau_step;
    theta_corr += theta_step;
    freq_corr += freq_step;
  endfunction

  function logic signed [31:0] tau_at(logic [63:0] t);
    return bdg_cmb_fixed::tau_model(model, t) + 32'(tau_corr);
  endfunction

  function logic [31:0] theta_at(logic [63:0] t);
    return bdg_cmb_fixed::theta_model(model, t) + 32'(theta_corr >>> 16);
  endfunction

  function void error(string reason);
    bdg_cmb_event e;
    e = new();
    e.clock = now_clock;
    e.align_err = 1;
    e.reason = reason;
    events.push_back(e);
    align_errors++;
    aligned = 0;
    epoch++;
    clear_marks();
  endfunction

  function int slot_of(longint index);
    longint mask;
    mask = longint'(line_samples - 1);
    return int'(index & mask);
  endfunction

  function void write_b(longint index, logic [31:0] data, longint unsigned clock);
    int slot;
    slot = slot_of(index);
    line_b[slot] = data;
    tag_b[slot] = index;
    epoch_b[slot] = epoch;
    clock_b[slot] = clock;
  endfunction

  // The first B mark and an A mark within the mark window align B
  function void try_align();
    longint start;
    if (aligned || !enable) return;
    if (mark_a_clock.size() == 0 || mark_b_clock.size() == 0) return;
    epoch++;
    aligned = 1;
    alignments++;
    start   = mark_a_index[0];
    b_index = start;
    foreach (held_b[k]) begin
      write_b(b_index, held_b[k], held_clock[k]);
      b_index++;
    end
    clear_marks();
  endfunction

  function void expire_marks();
    while (mark_a_clock.size() > 0 && now_clock - mark_a_clock[0] > longint'(mark_window)) begin
      if (aligned) begin
        error("A mark without a B mark");
        return;
      end
      void'(mark_a_clock.pop_front());
      void'(mark_a_index.pop_front());
    end
    while (mark_b_clock.size() > 0 && now_clock - mark_b_clock[0] > longint'(mark_window)) begin
      if (aligned) begin
        error("B mark without an A mark");
        return;
      end
      void'(mark_b_clock.pop_front());
      void'(mark_b_beat.pop_front());
      held_b.delete();
      held_clock.delete();
    end
  endfunction

  // One clock of both ports, with T the time counter of the clock
  function void step(logic [63:0] t, bit a_valid, logic [31:0] a_data, bit a_user, bit b_valid,
                     logic [31:0] b_data, bit b_user);
    now_clock = t;
    theta_corr += freq_corr;
    expire_marks();

    // Port A
    if (a_valid) begin
      line_a[slot_of(a_index)] = a_data;
      tag_a[slot_of(a_index)]  = a_index;
      if (a_user && enable) begin
        if (aligned && mark_b_clock.size() > 0) begin
          if (mark_b_beat[0] != a_index) error("marks on different indices");
          else begin
            void'(mark_b_clock.pop_front());
            void'(mark_b_beat.pop_front());
          end
        end else begin
          mark_a_clock.push_back(t);
          mark_a_index.push_back(a_index);
        end
      end
    end

    // Port B
    if (b_valid && enable) begin
      if (aligned) begin
        if (b_user) begin
          if (mark_a_clock.size() > 0) begin
            if (mark_a_index[0] != b_index) error("marks on different indices");
            else begin
              void'(mark_a_clock.pop_front());
              void'(mark_a_index.pop_front());
            end
          end else begin
            mark_b_clock.push_back(t);
            mark_b_beat.push_back(b_index);
          end
        end
        if (aligned) begin
          write_b(b_index, b_data, t);
          b_index++;
        end
      end else begin
        if (b_user) begin
          mark_b_clock.delete();
          mark_b_beat.delete();
          held_b.delete();
          held_clock.delete();
          mark_b_clock.push_back(t);
          mark_b_beat.push_back(b_beat);
        end
        if (mark_b_clock.size() > 0) begin
          held_b.push_back(b_data);
          held_clock.push_back(t);
        end
      end
      b_beat++;
    end
    if (!aligned) try_align();

    if (a_valid) read(t);
    if (a_valid) a_index++;

    // B's write index against A's
    if (aligned && (b_index - a_index > longint'(index_window) ||
                    a_index - b_index > longint'(index_window)))
      error("B index out of reach of A's");
  endfunction

  function bit b_readable(longint index, longint unsigned clock);
    int slot;
    if (index < 0) return 0;
    slot = slot_of(index);
    return tag_b[slot] == index && epoch_b[slot] == epoch && clock_b[slot] + b_lag <= clock;
  endfunction

  function real b_part(longint index, bit imag);
    int slot;
    slot = slot_of(index);
    return real'(imag ? bdg_cmb_fixed::iq_im(line_b[slot]) : bdg_cmb_fixed::iq_re(line_b[slot]));
  endfunction

  // Value of B between samples: the cubic, or a windowed sinc over the line when ideal is set
  function void interpolate(longint base, real mu, output real re, output real im);
    real w;
    real x;
    if (!ideal) begin
      re = bdg_cmb_fixed::lagrange(b_part(base - 1, 0), b_part(base, 0), b_part(base + 1, 0),
                                   b_part(base + 2, 0), mu);
      im = bdg_cmb_fixed::lagrange(b_part(base - 1, 1), b_part(base, 1), b_part(base + 1, 1),
                                   b_part(base + 2, 1), mu);
      return;
    end
    re = 0.0;
    im = 0.0;
    for (int k = -15; k <= 16; k++) begin
      if (!b_readable(base + k, now_clock)) continue;
      x = real'(k) - mu;
      w = (x == 0.0) ? 1.0 : $sin(bdg_dsp::pi() * x) / (bdg_dsp::pi() * x);
      w *= 0.5 + 0.5 * $cos(bdg_dsp::pi() * x / 17.0);
      re += w * b_part(base + k, 0);
      im += w * b_part(base + k, 1);
    end
  endfunction

  function void read(logic [63:0] t);
    bdg_cmb_pair p;
    longint at;
    longint base;
    real tau_samples;
    real delay;
    real mu;
    real re;
    real im;
    real turn;
    logic [63:0] t_model;
    int slot;

    p = new();
    p.index = a_index;
    p.clock = t;
    p.out_clock = t + 64'(latency);
    t_model = t - 64'(time_lag);

    // A at D_ref
    at = a_index - longint'(d_ref);
    p.a_re = 0;
    p.a_im = 0;
    if (at >= 0) begin
      slot = slot_of(at);
      if (tag_a[slot] == at) begin
        p.a_re = bdg_cmb_fixed::iq_re(line_a[slot]);
        p.a_im = bdg_cmb_fixed::iq_im(line_a[slot]);
      end
    end

    // B at D_ref - tau, clamped to what the line serves
    p.tau = tau_at(t_model);
    p.theta = theta_at(t_model);
    tau_samples = real'(p.tau) / 65536.0;
    delay = real'(d_ref) - tau_samples;
    p.clamped = 0;
    if (delay < delay_low || delay > delay_high) begin
      p.clamped = 1;
      delay = (delay < delay_low) ? delay_low : delay_high;
      p.tau = 32'($rtoi((real'(d_ref) - delay) * 65536.0));
      event_delay();
    end
    p.b_pos = real'(at) + real'(p.tau) / 65536.0;
    base = longint'($floor(p.b_pos));
    mu = p.b_pos - real'(base);
    p.b_ok = enable && aligned && b_readable(base - 1, t) && b_readable(base, t) &&
        b_readable(base + 1, t) && b_readable(base + 2, t);
    p.b_re = 0.0;
    p.b_im = 0.0;
    if (p.b_ok) begin
      interpolate(base, mu, re, im);
      turn   = -2.0 * bdg_dsp::pi() * real'(p.theta) / 4294967296.0;
      p.b_re = re * $cos(turn) - im * $sin(turn);
      p.b_im = re * $sin(turn) + im * $cos(turn);
    end
    last_tau   = p.tau;
    last_theta = p.theta;
    if (keep_pairs) pairs.push_back(p);
  endfunction

  function void event_delay();
    bdg_cmb_event e;
    e = new();
    e.clock = now_clock;
    e.delay_err = 1;
    e.reason = "tau outside the line";
    events.push_back(e);
    delay_errors++;
  endfunction

endclass

// Result of one block of the back end
class bdg_cmb_block;
  int  number;
  real r0_re;
  real r0_im;
  real coherent_re;
  real coherent_im;
  real noncoherent;
  real early;
  real late;
  real power_a;
  real power_b;
  real noise_ref;
  real phase;
  real freq_det;
  real delay_det;
  bit  good;
  bit  locked;
  bit  lock_event;
  bit  unlock_event;
  real theta_step;
  real freq_step;
  real tau_step;
endclass

// Back end in floating point: sub-block and block sums over in-window pairs, the detectors,
// the loops, the lock test and the weights. pair() takes one fe output pair and returns the
// block it completes, or null.
class bdg_cmb_be_model;

  // Settings
  int ks = 256;
  int kb = 64;
  real kp;
  real ki;
  real delay_k;
  real freq_k;
  real lock_mag;
  real lock_phase;
  int lock_count;
  int unlock_count;
  int decim = 1;
  real freq_scale = 1.0;

  // Sub-block sums and the pair before the current one
  real r0_re;
  real r0_im;
  real rm_re;
  real rm_im;
  real rp_re;
  real rp_im;
  real pa;
  real pb;
  int in_sub;
  bit have_last;
  real last_a_re;
  real last_a_im;
  real last_b_re;
  real last_b_im;
  real before_b_re;
  real before_b_im;
  bit have_before;

  // Block sums
  real sub_re[$];
  real sub_im[$];
  real block_s;
  real block_early;
  real block_late;
  real block_pa;
  real block_pb;
  real freq_sum;
  bit have_prev_sub;
  real prev_re;
  real prev_im;

  // Loop and lock state
  real integ;
  bit locked;
  int good_run;
  int bad_run;
  int blocks;
  bdg_cmb_block results[$];

  function new();
    reset();
  endfunction

  function void set_cfg(bdg_cmb_cfg_t cfg);
    ks = 1 << cfg.ks_log2;
    kb = 1 << cfg.kb_log2;
    kp = bdg_cmb_fixed::gain_value(cfg.phase_kp);
    ki = bdg_cmb_fixed::gain_value(cfg.phase_ki);
    delay_k = bdg_cmb_fixed::gain_value(cfg.delay_k);
    freq_k = bdg_cmb_fixed::gain_value(cfg.freq_k);
    lock_mag = real'(cfg.lock_mag);
    lock_phase = real'(cfg.lock_phase) / 65536.0;
    lock_count = cfg.lock_count;
    unlock_count = cfg.unlock_count;
  endfunction

  function void reset();
    clear_sub();
    clear_block();
    have_last = 0;
    have_before = 0;
    have_prev_sub = 0;
    integ = 0.0;
    locked = 0;
    good_run = 0;
    bad_run = 0;
    blocks = 0;
  endfunction

  function void clear_sub();
    r0_re = 0.0;
    r0_im = 0.0;
    rm_re = 0.0;
    rm_im = 0.0;
    rp_re = 0.0;
    rp_im = 0.0;
    pa = 0.0;
    pb = 0.0;
    in_sub = 0;
  endfunction

  function void clear_block();
    sub_re.delete();
    sub_im.delete();
    block_s = 0.0;
    block_early = 0.0;
    block_late = 0.0;
    block_pa = 0.0;
    block_pb = 0.0;
    freq_sum = 0.0;
  endfunction

  // A partial block is dropped at window close
  function void close_window();
    clear_sub();
    clear_block();
    have_last = 0;
    have_before = 0;
    have_prev_sub = 0;
  endfunction

  // R0 = sum A conj(B), R-1 with B one sample early, R+1 with B one sample late. The pair is
  // summed one pair late so that its late neighbour is known.
  function bdg_cmb_block pair(real a_re, real a_im, real b_re, real b_im, bit in_win);
    bdg_cmb_block done;
    done = null;
    if (!in_win) begin
      if (have_last) done = accumulate(b_re, b_im);
      have_last   = 0;
      have_before = 0;
      return done;
    end
    if (have_last) done = accumulate(b_re, b_im);
    if (have_last) begin
      before_b_re = last_b_re;
      before_b_im = last_b_im;
      have_before = 1;
    end
    last_a_re = a_re;
    last_a_im = a_im;
    last_b_re = b_re;
    last_b_im = b_im;
    have_last = 1;
    return done;
  endfunction

  function bdg_cmb_block accumulate(real next_re, real next_im);
    r0_re += last_a_re * last_b_re + last_a_im * last_b_im;
    r0_im += last_a_im * last_b_re - last_a_re * last_b_im;
    if (have_before) begin
      rm_re += last_a_re * before_b_re + last_a_im * before_b_im;
      rm_im += last_a_im * before_b_re - last_a_re * before_b_im;
    end
    rp_re += last_a_re * next_re + last_a_im * next_im;
    rp_im += last_a_im * next_re - last_a_re * next_im;
    pa += last_a_re * last_a_re + last_a_im * last_a_im;
    pb += last_b_re * last_b_re + last_b_im * last_b_im;
    in_sub++;
    if (in_sub < ks) return null;
    return end_sub();
  endfunction

  function bdg_cmb_block end_sub();
    if (have_prev_sub) freq_sum += r0_im * prev_re - r0_re * prev_im;
    prev_re = r0_re;
    prev_im = r0_im;
    have_prev_sub = 1;
    sub_re.push_back(r0_re);
    sub_im.push_back(r0_im);
    block_s += r0_re * r0_re + r0_im * r0_im;
    block_early += $sqrt(rm_re * rm_re + rm_im * rm_im);
    block_late += $sqrt(rp_re * rp_re + rp_im * rp_im);
    block_pa += pa;
    block_pb += pb;
    clear_sub();
    if (sub_re.size() < kb) return null;
    return end_block();
  endfunction

  // Coherent sum after taking out the block's mean phase step between sub-blocks
  function bdg_cmb_block end_block();
    bdg_cmb_block r;
    real step;
    real cr;
    real ci;
    real turn;
    real cross_re;
    real cross_im;
    r = new();
    r.number = blocks;
    cross_re = 0.0;
    cross_im = 0.0;
    for (int k = 1; k < sub_re.size(); k++) begin
      cross_re += sub_re[k] * sub_re[k-1] + sub_im[k] * sub_im[k-1];
      cross_im += sub_im[k] * sub_re[k-1] - sub_re[k] * sub_im[k-1];
    end
    step = (sub_re.size() > 1) ? $atan2(cross_im, cross_re) : 0.0;
    cr   = 0.0;
    ci   = 0.0;
    foreach (sub_re[k]) begin
      turn = -step * (real'(k) - 0.5 * real'(sub_re.size() - 1));
      cr += sub_re[k] * $cos(turn) - sub_im[k] * $sin(turn);
      ci += sub_re[k] * $sin(turn) + sub_im[k] * $cos(turn);
    end
    r.r0_re = sub_re[sub_re.size()-1];
    r.r0_im = sub_im[sub_im.size()-1];
    r.coherent_re = cr;
    r.coherent_im = ci;
    r.noncoherent = block_s;
    r.early = block_early;
    r.late = block_late;
    r.power_a = block_pa;
    r.power_b = block_pb;
    // With noise alone, the mean of the non-coherent sum is Pa Pb / (K_s K_b)
    r.noise_ref = block_pa * block_pb / (real'(ks) * real'(kb));
    r.phase = $atan2(ci, cr) / (2.0 * bdg_dsp::pi());
    r.freq_det = freq_sum;
    r.delay_det = (block_early + block_late > 0.0) ?
        (block_late - block_early) / (block_late + block_early) : 0.0;
    r.good = block_s >= lock_mag * r.noise_ref && bdg_dsp::abs_real(r.phase) <= lock_phase;
    update_lock(r);
    update_loops(r);
    blocks++;
    results.push_back(r);
    clear_block();
    return r;
  endfunction

  function void update_lock(bdg_cmb_block r);
    if (r.good) begin
      good_run++;
      bad_run = 0;
      if (!locked && good_run >= lock_count) begin
        locked = 1;
        r.lock_event = 1;
      end
    end else begin
      bad_run++;
      good_run = 0;
      if (locked && bad_run >= unlock_count) begin
        locked = 0;
        r.unlock_event = 1;
      end
    end
    r.locked = locked;
  endfunction

  // Steps in the input side's units: theta in cycles, frequency in cycles per clock and tau in
  // input samples. The residual phase of B shows as -arg(R0), so theta moves by +phase error.
  function void update_loops(bdg_cmb_block r);
    real error;
    r.theta_step = 0.0;
    r.freq_step  = 0.0;
    r.tau_step   = 0.0;
    if (!r.good) return;
    error = -r.phase;
    integ += ki * error;
    r.theta_step = kp * error;
    r.freq_step  = (ki * error + freq_k * r.freq_det) * freq_scale;
    r.tau_step   = delay_k * r.delay_det * real'(decim);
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

  // Profile source A -> A, B -> B, combination -> combination only when enabled, aligned
  // and locked, else A with fallback. Disabled, every source gives A, flagged unless A asked.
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
    if (!enable) begin
      used = CMB_SOURCE_A;
      fallback = (source != CMB_SOURCE_A);
    end else if (source == CMB_SOURCE_SUM) begin
      used = (is_aligned && is_locked) ? CMB_SOURCE_SUM : CMB_SOURCE_A;
      fallback = !(is_aligned && is_locked);
    end else used = source;
  endfunction

  function void close(logic signed [31:0] tau_close, logic [31:0] theta_close);
    tau   = tau_close;
    theta = theta_close;
  endfunction

  function bdg_cmb_rec_t rec();
    bdg_cmb_rec_t r;
    r = '0;
    r.enabled = enabled;
    r.source = used;
    r.locked = locked;
    r.fallback = fallback;
    r.align_err = align_err;
    r.delay_err = delay_err;
    r.tau = tau;
    r.theta = theta;
    return r;
  endfunction

  // Words 0x40 to 0x4C of the status record
  function void words(output logic [31:0] w[4]);
    w[0] = {25'h0, aligned, delay_err, align_err, fallback, locked, 2'(used)};
    w[1] = tau;
    w[2] = theta;
    w[3] = '0;
  endfunction

  // Output sample of this window's source from the two front ends' samples
  function bdg_sample_t output_sample(bdg_sample_t a, bdg_sample_t b, logic [15:0] w_a,
                                      logic [15:0] w_b);
    bdg_sample_t zero;
    zero = '0;
    if (used == CMB_SOURCE_B && !aligned) return zero;
    return bdg_cmb_fixed::combine(a, b, used, w_a, w_b);
  endfunction
endclass
