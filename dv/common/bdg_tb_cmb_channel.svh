// Two-antenna channel, the B port's sample source and the marks on both ports

// One antenna's view of a burst: the burst's waveform at t - delay(t) Ts, turned by
// +phase(t) cycles and scaled by gain, where t is the clock of the sample instant.
//
// The combiner's tau is B's delay minus A's and its theta B's phase minus A's. With A left
// at the identity, B is late by tau input samples and carries +theta, so B read at A-index +
// tau and turned by -theta lines up with A. A positive delay_rate makes B later as time goes.
class bdg_cmb_channel;

  real gain = 1.0;
  bit signal_on = 1;

  // Delay in input samples and phase in cycles at the clock epoch, with their rates per clock
  real epoch = 0.0;
  real delay = 0.0;
  real delay_rate = 0.0;
  real phase = 0.0;
  real fringe = 0.0;
  real fringe_rate = 0.0;

  function real delay_at(real t);
    return delay + delay_rate * (t - epoch);
  endfunction

  function real phase_at(real t);
    real dt;
    dt = t - epoch;
    return phase + fringe * dt + 0.5 * fringe_rate * dt * dt;
  endfunction

  function bit identity();
    return gain == 1.0 && signal_on && delay == 0.0 && delay_rate == 0.0 && phase == 0.0 &&
        fringe == 0.0 && fringe_rate == 0.0;
  endfunction

  // Signal gain for an Es/N0 of esn0_db on this port, given the burst's own Es/N0 against the
  // air's noise floor and this port's noise rms
  function void set_esn0(bdg_burst b, real esn0_db, real air_noise_rms, real port_noise_rms);
    real own_db;
    bdg_pm_burst pm;
    own_db = $cast(pm, b) ? pm.es_total_db : b.esn0_db;
    gain   = $pow(10.0, (esn0_db - own_db) / 20.0) * port_noise_rms / air_noise_rms;
  endfunction

  // Samples first .. first + count - 1 of the grid t0 + n ts, no noise
  function void view(bdg_burst_gen gen, bdg_burst b, real t0, real ts, longint first, int count,
                     ref real re[], ref real im[]);
    bdg_pm_burst pm;
    bdg_pm_burst_gen pm_gen;
    bit is_pm;
    real one_re[];
    real one_im[];
    real t;
    real turn;
    real c;
    real s;
    is_pm = $cast(pm, b);
    if (is_pm && !$cast(pm_gen, gen))
      $fatal(1, "channel: PM burst %0d needs the PM generator", b.burst_id);
    re = new[count];
    im = new[count];
    for (int n = 0; n < count; n++) begin
      re[n] = 0.0;
      im[n] = 0.0;
      if (!signal_on) continue;
      t = t0 + real'(first + n) * ts;

      // The burst's sample at t - delay: first sample of a grid shifted by the delay
      if (is_pm) pm_gen.waveform_pm(pm, t0 - delay_at(t) * ts, ts, first + n, 1, one_re, one_im);
      else gen.waveform(b, t0 - delay_at(t) * ts, ts, first + n, 1, one_re, one_im);

      turn = 2.0 * bdg_dsp::pi() * phase_at(t);
      c = $cos(turn);
      s = $sin(turn);
      re[n] = gain * (one_re[0] * c - one_im[0] * s);
      im[n] = gain * (one_re[0] * s + one_im[0] * c);
    end
  endfunction

  // Samples the delayed burst touches, with a margin for the delay's change over the burst
  function void extent(bdg_burst_gen gen, bdg_burst b, real t0, real ts, output longint first,
                       output int count);
    bdg_pm_burst pm;
    bdg_pm_burst_gen pm_gen;
    real reach;
    real t_end;
    int margin;
    if ($cast(pm, b) && $cast(pm_gen, gen)) pm_gen.extent_pm(pm, t0, ts, first, count);
    else gen.extent(b, t0, ts, first, count);
    t_end = t0 + real'(first + count) * ts;
    reach = bdg_dsp::abs_real(delay_at(t0 + real'(first) * ts));
    if (bdg_dsp::abs_real(delay_at(t_end)) > reach) reach = bdg_dsp::abs_real(delay_at(t_end));
    margin = int'($ceil(reach)) + 2;
    first -= margin;
    count += 2 * margin;
    if (first < 0) begin
      count += int'(first);
      first = 0;
    end
  endfunction

endclass

// Both ports of the two antennas on one sampling clock. Port A's samples come from the
// existing sample source (bdg_iq_driver), which this class feeds with A's view of each burst.
// This class drives port B and the marks of both ports.
//
// Sample n of either port is taken at t0 + n Ts. A mark goes on sample n of both ports when
// n >= mark_first and (n - mark_first) is a multiple of mark_period. B's beats follow the grid
// late by skew clocks (negative: B ahead of A), each delayed by its own jitter, with gaps of
// its own. B samples due before start are never sent.
class bdg_cmb_driver;

  virtual bdg_tb_iq_if a_vif;
  virtual bdg_tb_iq_if b_vif;
  bdg_air_cfg air;
  bdg_burst_gen gen;
  bdg_iq_driver a;

  bdg_cmb_channel chan_a;
  bdg_cmb_channel chan_b;

  // Port B: sent at all, noise floor and its seed
  bit b_on = 1;
  real b_noise_rms;
  bit b_noise_on = 1;
  longint unsigned b_noise_seed;

  // B's valid pattern against A's grid
  int skew = 0;
  int jitter_max = 0;
  longint b_gap_at[$];
  int b_gap_clocks[$];

  // Marks, and the faults that can be put on them
  longint mark_period = 0;
  longint mark_first = 0;
  longint a_mark_drop[$];
  longint b_mark_drop[$];
  longint b_mark_move_at[$];
  int b_mark_move_by[$];
  longint b_mark_extra[$];

  // B slips: at sample n, -1 drops it, +1 sends it twice
  longint slip_at[$];
  int slip_dir[$];

  bdg_burst bursts[$];
  longint span_first[$];
  int span_count[$];
  real span_re[$][];
  real span_im[$][];

  // Progress, read by the tests
  real t0;
  longint a_next;
  longint b_next;
  longint b_beats;
  int b_refused;
  int a_marks_sent;
  int b_marks_sent;
  bit repeat_done;
  bit running;

  function new(virtual bdg_tb_iq_if a_vif, virtual bdg_tb_iq_if b_vif, bdg_air_cfg air,
               bdg_burst_gen gen, bdg_iq_driver a, longint unsigned seed);
    this.a_vif = a_vif;
    this.b_vif = b_vif;
    this.air = air;
    this.gen = gen;
    this.a = a;
    chan_a = new();
    chan_b = new();
    b_noise_rms = air.noise_rms;
    b_noise_seed = seed * 5 + 11;
    running = 0;
  endfunction

  // Start both grids at a time of the block's counter; use this in place of a.start
  function void start(real t_start);
    a.start(t_start);
    t0 = t_start;
    a_next = 0;
    b_next = 0;
    while (b_clock(b_next) < longint'($ceil(t_start))) b_next++;
    b_beats = 0;
    repeat_done = 0;
    running = 1;
  endfunction

  function void restart(real t_start);
    a.restart(t_start);
    bursts.delete();
    span_first.delete();
    span_count.delete();
    span_re.delete();
    span_im.delete();
    b_gap_at.delete();
    b_gap_clocks.delete();
    slip_at.delete();
    slip_dir.delete();
    start(t_start);
  endfunction

  // Put one burst on both antennas
  function void add_burst(bdg_burst b);
    longint first;
    int count;
    real re[];
    real im[];
    bdg_pm_burst pm;
    bdg_pm_burst_gen pm_gen;

    if (chan_a.identity()) begin
      if ($cast(pm, b) && $cast(pm_gen, gen)) pm_gen.add_to(a, pm);
      else a.add_burst(b);
    end else begin
      chan_a.extent(gen, b, a.t0, air.clocks_per_sample, first, count);
      if (first < a.next_sample)
        $error(
            "burst %0d starts on A at sample %0d, already sent up to %0d",
            b.burst_id,
            first,
            a.next_sample
        );
      chan_a.view(gen, b, a.t0, air.clocks_per_sample, first, count, re, im);
      a.bursts.push_back(b);
      a.span_first.push_back(first);
      a.span_count.push_back(count);
      a.span_re.push_back(re);
      a.span_im.push_back(im);
    end

    chan_b.extent(gen, b, t0, air.clocks_per_sample, first, count);
    if (first < b_next)
      $error(
          "burst %0d starts on B at sample %0d, already sent up to %0d", b.burst_id, first, b_next
      );
    chan_b.view(gen, b, t0, air.clocks_per_sample, first, count, re, im);
    bursts.push_back(b);
    span_first.push_back(first);
    span_count.push_back(count);
    span_re.push_back(re);
    span_im.push_back(im);
  endfunction

  // B sample n as the port sees it
  function void b_sample_value(longint n, output int re_q, output int im_q);
    real re;
    real im;
    re = 0.0;
    im = 0.0;
    if (b_noise_on) begin
      re = b_noise_rms * bdg_rng::gauss_at(b_noise_seed, n, 0);
      im = b_noise_rms * bdg_rng::gauss_at(b_noise_seed, n, 1);
    end
    foreach (span_first[s])
    if (n >= span_first[s] && n < span_first[s] + span_count[s]) begin
      re += span_re[s][n-span_first[s]];
      im += span_im[s][n-span_first[s]];
    end
    re_q = a.quantize(re);
    im_q = a.quantize(im);
  endfunction

  function void b_samples(longint first, int count, bdg_cvec x);
    int re_q;
    int im_q;
    x.re = new[count];
    x.im = new[count];
    for (int n = 0; n < count; n++) begin
      b_sample_value(first + n, re_q, im_q);
      x.re[n] = real'(re_q);
      x.im[n] = real'(im_q);
    end
  endfunction

  // The combiner's tau (input samples) and theta (cycles) that line B up with A's sample taken
  // at clock t. B's sample n + tau was taken tau samples later than A's sample n, so tau solves
  // tau = delay_b(t + tau Ts) - delay_a(t), and theta is B's phase at that later instant less
  // A's. With a delay or fringe rate this differs from the values at t by the rate times
  // tau Ts, which reaches a quarter sample or cycle at the largest rates and delays.
  function real tau_truth(real t);
    real tau;
    tau = chan_b.delay_at(t) - chan_a.delay_at(t);
    repeat (4) tau = chan_b.delay_at(t + tau * air.clocks_per_sample) - chan_a.delay_at(t);
    return tau;
  endfunction

  function real theta_truth(real t);
    return chan_b.phase_at(t + tau_truth(t) * air.clocks_per_sample) - chan_a.phase_at(t);
  endfunction

  // Model registers for an epoch t0 (a clock) and the D_ref in use: tau0 and theta0 at t0, and
  // their rates per clock x 2^48 over the next 2^20 clocks. The models are evaluated at the
  // clock of the beat that reads A's sample, which was taken D_ref samples earlier, so the set
  // describes the channel D_ref Ts clocks before its own clock. The few clocks between a
  // sample's instant and its beat's model clock are left out, and so is the fringe rate's
  // second order. The rates' registers reach 2^-17 per clock (3.2 kHz of fringe at 425 MHz).
  function bdg_cmb_model_t model_set(longint unsigned t0, int d_ref = 0);
    bdg_cmb_model_t m;
    real at;
    real span;
    real tau_rate;
    real fringe;
    real turn;
    span = 1048576.0;
    at = real'(t0) - real'(d_ref) * air.clocks_per_sample;
    m.t0 = t0;
    m.tau0 = 32'(longint'($floor(tau_truth(at) * 65536.0 + 0.5)));
    tau_rate = (tau_truth(at + span) - tau_truth(at)) / span;
    m.tau_rate = 32'(longint'($floor(tau_rate * 281474976710656.0 + 0.5)));
    turn = theta_truth(at);
    turn = turn - $floor(turn);
    m.theta0 = 32'(longint'($floor(turn * 4294967296.0 + 0.5)));
    fringe = (theta_truth(at + span) - theta_truth(at)) / span;
    m.fringe = 32'(longint'($floor(fringe * 281474976710656.0 + 0.5)));
    if (bdg_dsp::abs_real(
            tau_rate
        ) >= 2147483648.0 / 281474976710656.0 || bdg_dsp::abs_real(
            fringe
        ) >= 2147483648.0 / 281474976710656.0)
      $error(
          "channel: delay rate %g or fringe %g per clock is outside the model registers",
          tau_rate,
          fringe
      );
    return m;
  endfunction

  // B's view of the burst alone on the grid, unquantized, for the model's signal references
  function void b_clean(bdg_burst b, longint first, int count, bdg_cvec x);
    chan_b.view(gen, b, t0, air.clocks_per_sample, first, count, x.re, x.im);
  endfunction

  // Marks
  function bit on_mark_grid(longint n);
    return mark_period > 0 && n >= mark_first && (n - mark_first) % mark_period == 0;
  endfunction

  function bit a_mark(longint n);
    if (!on_mark_grid(n)) return 0;
    foreach (a_mark_drop[k]) if (a_mark_drop[k] == n) return 0;
    return 1;
  endfunction

  function bit b_mark(longint n);
    foreach (b_mark_extra[k]) if (b_mark_extra[k] == n) return 1;
    foreach (b_mark_move_at[k]) begin
      if (b_mark_move_at[k] == n) return 0;
      if (b_mark_move_at[k] + b_mark_move_by[k] == n) return 1;
    end
    if (!on_mark_grid(n)) return 0;
    foreach (b_mark_drop[k]) if (b_mark_drop[k] == n) return 0;
    return 1;
  endfunction

  // Clock in which B sample n is taken: A's grid instant rounded up, plus the skew and a
  // jitter of B's own that keeps the order
  function longint b_grid_clock(longint n);
    longint base;
    longint unsigned mix;
    int jitter;
    int limit;
    base   = longint'($ceil(t0 + real'(n) * air.clocks_per_sample)) + longint'(skew);
    limit  = int'($floor(air.clocks_per_sample)) - 1;
    jitter = (jitter_max < limit) ? jitter_max : limit;
    if (jitter <= 0) return base;
    mix = (64'(n) + b_noise_seed) * 64'hC2B2_AE3D_27D4_EB4F;
    return base + longint'((mix >> 40) % longint'(jitter + 1));
  endfunction

  function longint b_clock(longint n);
    longint clock;
    longint late;
    clock = b_grid_clock(n);
    foreach (b_gap_at[g])
    if (n >= b_gap_at[g]) begin
      late = b_grid_clock(b_gap_at[g]) + longint'(b_gap_clocks[g]) + (n - b_gap_at[g]);
      if (late > clock) clock = late;
    end
    return clock;
  endfunction

  function void add_b_gap(longint at, int clocks);
    b_gap_at.push_back(at);
    b_gap_clocks.push_back(clocks);
  endfunction

  function void add_slip(longint at, int dir);
    slip_at.push_back(at);
    slip_dir.push_back(dir);
  endfunction

  function int slip_of(longint n);
    foreach (slip_at[k]) if (slip_at[k] == n) return slip_dir[k];
    return 0;
  endfunction

  // A's marks follow A's own sample source, which sends sample a_next in the same clock as
  // this does by the same rule, so the mark lands on the beat it belongs to
  task automatic run();
    int re_q;
    int im_q;
    longint now;
    a_vif.tuser  <= 1'b0;
    b_vif.tvalid <= 1'b0;
    b_vif.tdata  <= '0;
    b_vif.tuser  <= 1'b0;
    forever begin
      @(posedge a_vif.clk);
      if (b_vif.tvalid && !b_vif.tready) b_refused++;
      a_vif.tuser  <= 1'b0;
      b_vif.tvalid <= 1'b0;
      b_vif.tuser  <= 1'b0;
      if (!running) continue;
      if (a.t0 != t0) $fatal(1, "cmb driver: port A restarted without the driver's start");
      now = longint'(a_vif.time_now) + 1;

      // Port A's mark
      if (a.running && now >= longint'(a.accept_clock(a_next))) begin
        if (!a.manual && a_mark(a_next)) begin
          a_vif.tuser <= 1'b1;
          a_marks_sent++;
        end
        a_next++;
      end

      // Port B
      if (slip_of(b_next) < 0) b_next++;
      if (now >= b_clock(b_next)) begin
        if (b_on) begin
          b_sample_value(b_next, re_q, im_q);
          b_vif.tvalid <= 1'b1;
          b_vif.tdata  <= {16'(im_q), 16'(re_q)};
          if (b_mark(b_next) && !repeat_done) begin
            b_vif.tuser <= 1'b1;
            b_marks_sent++;
          end
          b_beats++;
        end
        if (slip_of(b_next) > 0 && !repeat_done) repeat_done = 1;
        else begin
          repeat_done = 0;
          b_next++;
        end
      end
    end
  endtask

endclass
