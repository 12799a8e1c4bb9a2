// Timing loop of the model

// Cubic interpolation at two samples per unit (a symbol, or a chip in the PM mode), a Gardner
// detector that is data-aided over a known prefix, and a second-order loop. A burst starts from
// the acquisition's position and a rate of zero.
class bdg_tb_timing_loop;

  // Samples per unit with no rate error
  real nominal_period = 2.0;

  // Loop gains per unit on the normalized detector, and the delay in units from a detector
  // output to the period it changes
  real kp = 0.0;
  real ki = 0.0;
  int delay = 0;

  // Integrator range in samples per unit (2^26 of 2^-32 samples)
  real rate_limit = 1.0 / 64.0;

  // The detector output is divided by the mean on-time power over about this many units, so
  // the loop gain does not follow the AGC or the burst's level
  real power_units = 32.0;

  // Mean detector gain per sample of timing error after the normalization, for raised-cosine
  // pulses of roll-off 0.35 and no noise
  real kd = 0.6;

  // Results: on-time values and their instants (samples of x), the period set at each unit,
  // the normalized detector output and the final integrator
  real on_re[];
  real on_im[];
  real instant[];
  real period[];
  real error[];
  real rate;

  // Gains for a noise bandwidth bn per unit, damping 0.707, on the detector gain kd scaled by
  // the signal's share of the on-time power
  function void set_bandwidth(real bn, real esn0_db = 100.0);
    real zeta;
    real wn;
    real share;
    zeta = 0.7071;
    wn = 8.0 * zeta * bn / (4.0 * zeta * zeta + 1.0);
    share = 1.0 / (1.0 + $pow(10.0, -esn0_db / 10.0));
    kp = 2.0 * zeta * wn / (kd * share);
    ki = wn * wn / (kd * share);
  endfunction

  static function real cubic(real xm1, real x0, real x1, real x2, real mu);
    real c1;
    real c2;
    real c3;
    c1 = -xm1 / 3.0 - x0 / 2.0 + x1 - x2 / 6.0;
    c2 = xm1 / 2.0 - x0 + x1 / 2.0;
    c3 = -xm1 / 6.0 + x0 / 2.0 - x1 / 2.0 + x2 / 6.0;
    return ((c3 * mu + c2) * mu + c1) * mu + x0;
  endfunction

  // Value at t (samples of x); samples outside x are zero
  static function void value_at(bdg_cvec x, real t, output real re, output real im);
    int  base;
    real mu;
    real tap_re[4];
    real tap_im[4];
    base = int'($floor(t));
    mu   = t - real'(base);
    for (int j = 0; j < 4; j++) begin
      if (base - 1 + j >= 0 && base - 1 + j < x.size()) begin
        tap_re[j] = x.re[base-1+j];
        tap_im[j] = x.im[base-1+j];
      end else begin
        tap_re[j] = 0.0;
        tap_im[j] = 0.0;
      end
    end
    re = cubic(tap_re[0], tap_re[1], tap_re[2], tap_re[3], mu);
    im = cubic(tap_im[0], tap_im[1], tap_im[2], tap_im[3], mu);
  endfunction

  // Runs count units from the first unit's instant start. known[k] is the known sign of unit k
  // (+1 or -1) or 0 where the unit is not known. Where units k-1 and k are both known and
  // equal, the detector output is 0, because such a pair has no transition.
  function void run(bdg_cvec x, real start, int count, real known[], real start_rate = 0.0);
    real t;
    real mid_re;
    real mid_im;
    real power;
    real weight;
    real applied;
    real integral;
    real e;

    on_re = new[count];
    on_im = new[count];
    instant = new[count];
    period = new[count];
    error = new[count];
    t = start;
    integral = start_rate;
    power = 0.0;

    for (int k = 0; k < count; k++) begin
      instant[k] = t;
      value_at(x, t, on_re[k], on_im[k]);

      // Running on-time power
      weight = 1.0 / real'(k + 1);
      if (weight < 1.0 / power_units) weight = 1.0 / power_units;
      power += weight * (on_re[k] * on_re[k] + on_im[k] * on_im[k] - power);

      // Gardner detector, positive when the instants are late
      e = 0.0;
      if (k > 0) begin
        value_at(x, instant[k-1] + period[k-1] / 2.0, mid_re, mid_im);
        e = mid_re * (on_re[k] - on_re[k-1]) + mid_im * (on_im[k] - on_im[k-1]);
        if (k < known.size() && known[k] != 0.0 && known[k-1] != 0.0 && known[k] == known[k-1])
          e = 0.0;
        if (power > 0.0) e /= power;
      end
      error[k] = e;

      // Second-order loop
      applied  = (k >= delay) ? error[k-delay] : 0.0;
      integral -= ki * applied;
      period[k] = nominal_period + integral - kp * applied;
      if (integral > rate_limit) integral = rate_limit;
      if (integral < -rate_limit) integral = -rate_limit;
      t += period[k];
    end
    rate = integral;
  endfunction

endclass
