// Reference of the combiner's blocks and lock state, included in bdg_cmb_tb_pkg

// Result of one finished block, waiting for its update
typedef struct {
  longint last_pair;
  longint update_at;
  bit     signal;
  bit     good;
  bit     uncertain;
  bit     cancelled;
  int     loads;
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
  int burst_cancelled;
  int ended;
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
    block.loads = 0;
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
    ended++;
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
  // cancels the update and the lock count; the block still counts and sets the status.
  // Loads that fall before the block stage takes the block are counted per block.
  function void cancel(longint now, bit load, bit enable);
    foreach (pending[k]) begin
      if (load && now > pending[k].last_pair && now < pending[k].update_at - 163)
        pending[k].loads++;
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
    if (block.cancelled) begin
      burst_cancelled += int'(block.loads >= 4);
      return 1;
    end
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
