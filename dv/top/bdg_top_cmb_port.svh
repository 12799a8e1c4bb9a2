// Aligned view of both antennas for the chain model

// The stream the front ends should see in a window, in the terms of the A-only chain model.
// View sample m is A's sample m, with B's sample m + tau turned back by B's phase, the two
// weighted and summed as the combiner does with B aligned and its loops settled on the
// channel. A's beat m + d_ref reaches the front ends and every window event is win_delay
// clocks late, so the view's clocks are A's accept clocks shifted back by win_delay.
class bdg_cmb_view extends bdg_iq_driver;

  bdg_iq_driver a;
  bdg_cmb_driver b;
  real w_a = 1.0;
  real w_b = 0.0;
  int d_ref = 0;
  longint win_delay = 0;

  // View samples whose B half is taken; outside them B adds nothing
  longint b_first = 0;
  longint b_last = 64'h7FFF_FFFF_FFFF_FFFF;

  function new(bdg_iq_driver a, bdg_cmb_driver b);
    super.new(a.vif, a.air, a.gen, 1);
    this.a = a;
    this.b = b;
  endfunction

  function void set(real w_a, real w_b, int d_ref, longint win_delay);
    this.w_a = w_a;
    this.w_b = w_b;
    this.d_ref = d_ref;
    this.win_delay = win_delay;
    b_first = 0;
    b_last = 64'h7FFF_FFFF_FFFF_FFFF;
    t0 = a.t0;
  endfunction

  virtual function longint unsigned accept_clock(longint n);
    return 64'(longint'(a.accept_clock(n + d_ref)) - win_delay);
  endfunction

  virtual function longint first_sample_at(real t);
    longint n;
    n = a.first_sample_at(t + real'(win_delay)) - d_ref;
    while (real'(accept_clock(n)) < t) n++;
    while (n > 0 && real'(accept_clock(n - 1)) >= t) n--;
    return n;
  endfunction

  // B's sample at a fractional index by cubic Lagrange interpolation, turned back by theta
  function void b_aligned(real at, output real re, output real im);
    longint base;
    real mu;
    real weight[4];
    int bq_re;
    int bq_im;
    real sr;
    real si;
    real phase;
    base = longint'($floor(at));
    mu = at - real'(base);
    weight[0] = -mu * (mu - 1.0) * (mu - 2.0) / 6.0;
    weight[1] = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0;
    weight[2] = -(mu + 1.0) * mu * (mu - 2.0) / 2.0;
    weight[3] = (mu + 1.0) * mu * (mu - 1.0) / 6.0;
    sr = 0.0;
    si = 0.0;
    for (int k = 0; k < 4; k++) begin
      b.b_sample_value(base - 1 + k, bq_re, bq_im);
      sr += weight[k] * real'(bq_re);
      si += weight[k] * real'(bq_im);
    end
    phase = -2.0 * bdg_dsp::pi() * b.chan_b.phase_at(t0 + at * air.clocks_per_sample);
    re = sr * $cos(phase) - si * $sin(phase);
    im = sr * $sin(phase) + si * $cos(phase);
  endfunction

  virtual function void samples(longint first, int count, bdg_cvec x);
    int  aq_re;
    int  aq_im;
    real br;
    real bi;
    real delay;
    bit  noise_on;

    // B's noise follows the air's switch here, so that the model can take the signal alone
    noise_on = b.b_noise_on;
    b.b_noise_on = noise_on && air.noise_on;
    x.re = new[count];
    x.im = new[count];
    for (int n = 0; n < count; n++) begin
      a.sample_value(first + n, aq_re, aq_im);
      br = 0.0;
      bi = 0.0;
      if (w_b != 0.0 && first + n >= b_first && first + n <= b_last) begin
        delay = b.chan_b.delay_at(t0 + real'(first + n) * air.clocks_per_sample);
        b_aligned(real'(first + n) + delay, br, bi);
      end
      x.re[n] = w_a * real'(aq_re) + w_b * br;
      x.im[n] = w_a * real'(aq_im) + w_b * bi;
    end
    b.b_noise_on = noise_on;
  endfunction

endclass
