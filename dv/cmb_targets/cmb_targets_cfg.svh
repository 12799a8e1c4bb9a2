// Combiner settings and delay and fringe models of the target harnesses

// Loop settings: the phase loop's noise bandwidth per block (damping 0.707), the frequency
// detector and delay gains, and the lock test
real phase_bn = 0.05;
real freq_gain = 0.25;
real delay_gain = 0.1;
int lock_mag = 1024;
real lock_phase_cycles = 0.125;
int lock_count = 4;
int unlock_count = 4;
bit first_order = 0;
real kp_value;
real ki_value;

// Fringe-rate error per input sample that the sub-block length allows, K_s T <= 1 / (8 f_err)
function automatic real fringe_error_limit();
  return 1.0 / (8.0 * real'(1 << ks_log2) * real'(decim()));
endfunction

// Front-end output samples per clock as e x 2^12 + m, F = m 2^-(12 + e), smallest e
function automatic int combiner_freq_scale();
  real rate;
  int  e;
  int  m;
  rate = real'(rate_num) / (real'(rate_den) * real'(decim()));
  e = 0;
  while (int'(rate * 2.0 ** (12 + e) + 0.5) < 2048 && e < 15) e++;
  m = int'(rate * 2.0 ** (12 + e) + 0.5);
  if (m >= 4096) begin
    e--;
    m = int'(rate * 2.0 ** (12 + e) + 0.5);
  end
  return e * 4096 + m;
endfunction

// Gain as mant x 2^-shift with the mantissa in the top half of its range
function automatic bdg_gain_t gain(real value);
  bdg_gain_t g;
  int shift;
  real mant;
  g = '0;
  if (value <= 0.0) return g;
  shift = 0;
  mant  = value;
  while (mant < 32768.0 && shift < 63) begin
    mant *= 2.0;
    shift++;
  end
  g.mant  = 16'(int'(mant + 0.5) > 65535 ? 65535 : int'(mant + 0.5));
  g.shift = 6'(shift);
  return g;
endfunction

function automatic bdg_cmb_cfg_t combiner_cfg(int w_a, int w_b);
  bdg_cmb_cfg_t cfg;
  real zeta;
  real wn;
  zeta = 0.7071;
  wn = 8.0 * zeta * phase_bn / (4.0 * zeta * zeta + 1.0);
  kp_value = 2.0 * zeta * wn;
  ki_value = wn * wn;

  // Without the integral path the loop is first order, Bn = kp / (2 (2 - kp))
  if (first_order) begin
    kp_value = 4.0 * phase_bn / (1.0 + 2.0 * phase_bn);
    ki_value = 0.0;
  end
  cfg = '0;
  cfg.enable = 1'b1;
  cfg.d_ref = CMB_DREF_W'(d_ref);
  cfg.ks_log2 = 4'(ks_log2);
  cfg.kb_log2 = 4'(kb_log2);
  cfg.phase_kp = gain(kp_value);
  cfg.phase_ki = gain(ki_value);
  cfg.freq_k = gain(freq_gain);
  cfg.delay_k = gain(delay_gain);
  cfg.lock_mag = 16'(lock_mag);
  cfg.lock_phase = 16'(int'(lock_phase_cycles * 65536.0));
  cfg.lock_count = 8'(lock_count);
  cfg.unlock_count = 8'(unlock_count);
  cfg.w_a = 16'(w_a);
  cfg.w_b = 16'(w_b);
  return cfg;
endfunction

// Model set for the true channel at pair reference_pair, with the model errors added
function automatic bdg_cmb_model_t channel_model(longint reference_pair, real theta_error,
                                                 real tau_error, real fringe_error);
  bdg_cmb_model_t model;
  real b;
  real per_clock;
  per_clock = real'(rate_num) / real'(rate_den);
  b = b_needed(reference_pair);
  // A beat accepted in clock c uses the models of clock c - 6
  model.t0 = time_now + 64'(a_clock(reference_pair) - cycle + 1 - 6);
  model.tau0 = CMB_TAU_W'(longint'((b - real'(reference_pair - d_ref) + tau_error) * 65536.0));
  model.tau_rate = CMB_RATE_W'(longint'(src.tau_rate * per_clock * 281474976710656.0));
  model.theta0 = CMB_THETA_W'(longint'(wrap(src.theta(b) + theta_error) * 4294967296.0));
  model.fringe = CMB_RATE_W'(longint'(
        (src.fringe * (1.0 + src.tau_rate) + fringe_error) * per_clock * 281474976710656.0));
  return model;
endfunction

// Weights by the rule w_a^2 + w_b^2 = 1, w_b / w_a = sqrt of the branches' SNR ratio
function automatic void rule_weights(real esn0_a_db, real esn0_b_db, output int w_a,
                                     output int w_b);
  real ratio;
  real a;
  ratio = 10.0 ** ((esn0_b_db - esn0_a_db) / 10.0);
  a = 1.0 / $sqrt(1.0 + ratio);
  w_a = int'(32768.0 * a + 0.5);
  w_b = int'(32768.0 * a * $sqrt(ratio) + 0.5);
endfunction

