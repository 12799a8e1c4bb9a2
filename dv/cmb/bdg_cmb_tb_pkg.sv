// Combiner testbench: two-antenna source and fixed-point helpers
package bdg_cmb_tb_pkg;
  import bdg_pkg::*;

  `include "bdg_tb_util.svh"
  `include "bdg_tb_timing_loop.svh"
  `include "bdg_tb_cmb_model.svh"

  localparam real TWO_PI = 6.283185307179586;

  function automatic int sat(longint value, int bits);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) return int'(high);
    if (value < low) return int'(low);
    return int'(value);
  endfunction

  function automatic logic [31:0] pack_iq(int i, int q);
    return {16'(q), 16'(i)};
  endfunction

  function automatic int rail_i(logic [31:0] word);
    return int'($signed(word[15:0]));
  endfunction

  function automatic int rail_q(logic [31:0] word);
    return int'($signed(word[31:16]));
  endfunction

  // One burst seen by two antennas: a sum of tones common to both, B late by
  // tau input samples and turned by a phase, each with its own noise
  class cmb_source;
    bdg_rng rng;
    int tones;
    real freq[8];
    real amp[8];
    real phase[8];
    real noise_a;
    real noise_b;
    real gain_b;
    longint unsigned noise_seed;
    bit random_data;

    static function real wrap(real cycles);
      return cycles - $floor(cycles + 0.5);
    endfunction

    function new(bdg_rng rng);
      this.rng = rng;
      random_data = 1;
      gain_b = 1.0;
      noise_seed = rng.next();
      tones = 0;
    endfunction

    // Band-limited signal within plus or minus band cycles per input sample
    function void set_tones(int count, real band, real level);
      random_data = 0;
      tones = count;
      for (int k = 0; k < count; k++) begin
        freq[k]  = rng.uniform_range(-band, band);
        amp[k]   = level / $sqrt(real'(count)) * rng.uniform_range(0.7, 1.3);
        phase[k] = rng.uniform();
      end
    endfunction

    function void signal(real t, output real re, output real im);
      re = 0.0;
      im = 0.0;
      for (int k = 0; k < tones; k++) begin
        real angle = TWO_PI * (freq[k] * t + phase[k]);
        re += amp[k] * $cos(angle);
        im += amp[k] * $sin(angle);
      end
    endfunction

    function logic [31:0] random_word(longint unsigned instant, int port);
      longint unsigned z = instant * 64'h9E37_79B9_7F4A_7C15 + noise_seed + 64'(port) * 64'h1234_5678;
      z = (z ^ (z >> 29)) * 64'hBF58_476D_1CE4_E5B9;
      z = z ^ (z >> 32);
      return z[31:0];
    endfunction

    function logic [31:0] sample_a(longint instant);
      real re;
      real im;
      if (random_data) return random_word(instant, 0);
      signal(real'(instant), re, im);
      re += noise_a * bdg_rng::gauss_at(noise_seed, instant, 0);
      im += noise_a * bdg_rng::gauss_at(noise_seed, instant, 1);
      return pack_iq(
          sat(longint'($rtoi($floor(re + 0.5))), 16), sat(longint'($rtoi($floor(im + 0.5))), 16)
      );
    endfunction

    // B at instant n holds s(n - tau) turned by +turn cycles
    function logic [31:0] sample_b(longint instant, real tau, real turn);
      real re;
      real im;
      real out_re;
      real out_im;
      if (random_data) return random_word(instant, 1);
      signal(real'(instant) - tau, re, im);
      out_re = gain_b * (re * $cos(TWO_PI * turn) - im * $sin(TWO_PI * turn));
      out_im = gain_b * (re * $sin(TWO_PI * turn) + im * $cos(TWO_PI * turn));
      out_re += noise_b * bdg_rng::gauss_at(noise_seed + 1, instant, 0);
      out_im += noise_b * bdg_rng::gauss_at(noise_seed + 1, instant, 1);
      return pack_iq(
          sat(
              longint'($rtoi($floor(out_re + 0.5))), 16
          ),
          sat(
              longint'($rtoi($floor(out_im + 0.5))), 16)
      );
    endfunction
  endclass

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
    endfunction
  endclass

  // Result of one finished block, waiting for its update
  typedef struct {
    longint last_pair;
    longint update_at;
    bit     signal;
    bit     good;
    bit     uncertain;
    bit     cancelled;
    longint pa;
    longint pb;
    longint n_sum;
    longint s_i;
    longint s_q;
    longint c_angle;
    longint phi_sum;
    real    mp;
    real    mm;
    longint f16;
    longint p16;
    int     decim;
    int     freq_scale;
    int     ks;
    int     kb;
    longint r0_i;
    longint r0_q;
    longint power_a;
    longint power_b;
    real    phase;
  } cmb_block_t;

  // Back end's blocks and lock state: which pairs count and when they enter the multipliers,
  // the sums exactly, the angles in floating point, and each block's update clock. A block
  // whose phase lies within the page's bound of the lock limit is counted as uncertain.
  class cmb_block_ref;
    int ks;
    int kb;
    longint r0i;
    longint r0q;
    longint rpi;
    longint rpq;
    longint rmi;
    longint rmq;
    longint pa;
    longint pb;
    longint n_sum;
    longint s_i;
    longint s_q;
    real x_re;
    real x_im;
    real c_re;
    real c_im;
    longint phi;
    longint phi_sum;
    longint delta;
    real mp;
    real mm;
    real last_re;
    real last_im;
    int in_sub;
    int subs;
    int prev_ai;
    int prev_aq;
    int prev_bi;
    int prev_bq;

    // Pair queue: entry clocks of the pairs still summed
    longint entered[$];
    longint last_entry;
    longint kept_last;
    bit have_kept;
    int lost;
    int dropped;

    cmb_block_t pending[$];
    bit locked;
    int good_run;
    int bad_run;
    int blocks;
    int signal_blocks;
    int good_blocks;
    int uncertain;
    int cancelled;
    int lock_events;
    int unlock_events;
    cmb_block_t last;
    bit trace;

    // Profile of the window the pairs lie in, latched at its open
    int decim;
    int freq_scale;

    function new();
      rx_reset();
    endfunction

    function void rx_reset();
      locked   = 0;
      good_run = 0;
      bad_run  = 0;
      blocks   = 0;
      pending.delete();
      entered.delete();
      last_entry = -1000;
      have_kept  = 0;
      discard();
    endfunction

    function void discard();
      r0i = 0;
      r0q = 0;
      rpi = 0;
      rpq = 0;
      rmi = 0;
      rmq = 0;
      pa = 0;
      pb = 0;
      n_sum = 0;
      s_i = 0;
      s_q = 0;
      x_re = 0.0;
      x_im = 0.0;
      c_re = 0.0;
      c_im = 0.0;
      phi = 0;
      phi_sum = 0;
      delta = 0;
      mp = 0.0;
      mm = 0.0;
      in_sub = 0;
      subs = 0;
      prev_ai = 0;
      prev_aq = 0;
      prev_bi = 0;
      prev_bq = 0;
    endfunction

    // Model load or a disable; returns whether the combiner was locked
    function bit clear_lock();
      bit was = locked;
      locked   = 0;
      good_run = 0;
      bad_run  = 0;
      unlock_events += int'(was);
      return was;
    endfunction

    static function real wrap(real cycles);
      return cycles - $floor(cycles + 0.5);
    endfunction

    static function longint angle16(real re, real im);
      return longint'($floor($atan2(im, re) / TWO_PI * 65536.0 + 0.5));
    endfunction

    // A counted pair seen in clock at; 0 when it is lost at the queue
    function bit enter(longint at);
      longint q;
      while (entered.size() > 0 && entered[0] < at) void'(entered.pop_front());
      if (entered.size() >= 8) begin
        lost++;
        discard();
        return 0;
      end
      q = at + 1;
      if (last_entry + 4 > q) q = last_entry + 4;
      last_entry = q;
      entered.push_back(q);
      return 1;
    endfunction

    function void pair(int ai, int aq, int bi, int bq, bdg_cmb_cfg_t cfg, longint at);
      // The block's lengths are those of its first pair's clock
      if (in_sub == 0 && subs == 0) begin
        ks = cfg.ks_log2 < 4 ? 4 : cfg.ks_log2 > 12 ? 12 : int'(cfg.ks_log2);
        kb = cfg.kb_log2 > 8 ? 8 : int'(cfg.kb_log2);
      end
      r0i += longint'(ai) * bi + longint'(aq) * bq;
      r0q += longint'(aq) * bi - longint'(ai) * bq;
      rpi += longint'(prev_ai) * bi + longint'(prev_aq) * bq;
      rpq += longint'(prev_aq) * bi - longint'(prev_ai) * bq;
      rmi += longint'(ai) * prev_bi + longint'(aq) * prev_bq;
      rmq += longint'(aq) * prev_bi - longint'(ai) * prev_bq;
      pa += longint'(ai) * ai + longint'(aq) * aq;
      pb += longint'(bi) * bi + longint'(bq) * bq;
      prev_ai = ai;
      prev_aq = aq;
      prev_bi = bi;
      prev_bq = bq;
      in_sub++;
      if (in_sub == (1 << ks)) end_sub(cfg, at);
    endfunction

    function void end_sub(bdg_cmb_cfg_t cfg, longint at);
      longint si = r0i >>> ks;
      longint sq = r0q >>> ks;
      real re = real'(si);
      real im = real'(sq);
      real turn;
      n_sum += si * si + sq * sq;
      s_i += si;
      s_q += sq;
      mp += $sqrt(real'(rpi >>> ks) ** 2 + real'(rpq >>> ks) ** 2);
      mm += $sqrt(real'(rmi >>> ks) ** 2 + real'(rmq >>> ks) ** 2);
      if (subs > 0) begin
        x_re += re * last_re + im * last_im;
        x_im += im * last_re - re * last_im;
        delta = angle16(x_re, x_im);
        phi += delta;
      end
      phi_sum += phi;
      turn = TWO_PI * real'(phi) / 65536.0;
      c_re += re * $cos(turn) + im * $sin(turn);
      c_im += im * $cos(turn) - re * $sin(turn);
      last_re = re;
      last_im = im;
      subs++;
      r0i = 0;
      r0q = 0;
      rpi = 0;
      rpq = 0;
      rmi = 0;
      rmq = 0;
      in_sub = 0;
      if (subs == (1 << kb)) end_block(cfg, at);
    endfunction

    function void end_block(bdg_cmb_cfg_t cfg, longint at);
      cmb_block_t block;
      block.pa = pa;
      block.pb = pb;
      block.n_sum = n_sum;
      block.s_i = s_i;
      block.s_q = s_q;
      block.c_angle = angle16(c_re, c_im);
      block.phi_sum = phi_sum;
      block.mp = mp;
      block.mm = mm;
      block.f16 = subs > 1 ? delta : 0;
      block.decim = decim;
      block.freq_scale = freq_scale;
      block.cancelled = 0;
      block.last_pair = at;
      block.update_at = last_entry + (kb > 0 ? 223 : 208);
      block.ks = ks;
      block.kb = kb;
      if (trace)
        $display(
            "block ends: last pair in clock %0d entered %0d, previous kept %0d, update at %0d%s",
            at,
            last_entry,
            kept_last,
            block.update_at,
            have_kept && block.update_at - 163 - kept_last < 163 ? " (dropped)" : ""
        );
      // The block stage takes a block 163 clocks before its update
      if (have_kept && block.update_at - 163 - kept_last < 163) dropped++;
      else begin
        kept_last = block.update_at - 163;
        have_kept = 1;
        pending.push_back(block);
      end
      pa = 0;
      pb = 0;
      n_sum = 0;
      s_i = 0;
      s_q = 0;
      x_re = 0.0;
      x_im = 0.0;
      c_re = 0.0;
      c_im = 0.0;
      phi = 0;
      phi_sum = 0;
      delta = 0;
      mp = 0.0;
      mm = 0.0;
      subs = 0;
    endfunction

    // A model load after a block's last pair, or a disable in the clock before its update,
    // cancels the update and the lock count; the block still counts and sets the status
    function void cancel(longint now, bit load, bit enable);
      foreach (pending[k]) begin
        if (!pending[k].cancelled && ((load && now > pending[k].last_pair &&
            now < pending[k].update_at) || (!enable && now == pending[k].update_at - 1))) begin
          pending[k].cancelled = 1;
          cancelled++;
        end
      end
    endfunction

    // The block whose update is in this clock, if any; sets lock_now and unlock_now
    bit lock_now;
    bit unlock_now;

    // Results of a block with the settings its block stage read
    function void judge(bdg_cmb_cfg_t cfg);
      int ks_then = last.ks;
      int kb_then = last.kb;
      longint nc = last.n_sum >>> kb_then;
      longint nref;
      longint p16 = last.c_angle + (last.phi_sum >>> kb_then);
      real limit = real'(cfg.lock_phase);
      real margin = 8.0 + 2.0 * real'(1 << kb_then) + 1.0;
      real size;
      last.power_a = last.pa >>> (ks_then + kb_then);
      last.power_b = last.pb >>> (ks_then + kb_then);
      nref = (last.power_a * last.power_b) >>> ks_then;
      last.signal = 256 * nc >= longint'(cfg.lock_mag) * nref && nref > 0;
      last.phase = wrap(real'(p16) / 65536.0);
      last.p16 = longint'($floor(last.phase * 65536.0 + 0.5));
      size = last.phase < 0.0 ? -last.phase * 65536.0 : last.phase * 65536.0;
      last.good = last.signal && size <= limit;
      last.uncertain = last.signal && size - limit < margin && limit - size < margin;
      last.r0_i = last.s_i >>> kb_then;
      last.r0_q = last.s_q >>> kb_then;
      if (trace)
        $display(
            "block update: nc %0d nref %0d p %0.4f good %b%s",
            nc,
            nref,
            last.phase,
            last.good,
            last.cancelled ? " (cancelled)" : ""
        );
    endfunction

    // cfg is the settings 162 clocks back, where the block stage took the block, and counts
    // those of the clock before the update
    function bit update(longint now, bdg_cmb_cfg_t cfg, bdg_cmb_cfg_t counts);
      cmb_block_t block;
      lock_now   = 0;
      unlock_now = 0;
      if (pending.size() == 0 || pending[0].update_at != now) return 0;
      last = pending.pop_front();
      judge(cfg);
      block = last;
      blocks++;
      if (block.cancelled) return 1;
      signal_blocks += int'(block.signal);
      good_blocks += int'(block.good);
      uncertain += int'(block.uncertain);
      if (block.good) begin
        good_run++;
        bad_run = 0;
        if (!locked && good_run >= (counts.lock_count == 0 ? 1 : int'(counts.lock_count))) begin
          locked   = 1;
          lock_now = 1;
          lock_events++;
        end
      end else begin
        bad_run++;
        good_run = 0;
        if (locked && bad_run >= (counts.unlock_count == 0 ? 1 : int'(counts.unlock_count))) begin
          locked = 0;
          unlock_now = 1;
          unlock_events++;
        end
      end
      return 1;
    endfunction
  endclass

endpackage
