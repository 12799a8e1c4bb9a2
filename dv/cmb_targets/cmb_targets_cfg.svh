// Combiner settings and delay and fringe models of the target harnesses

  // Loop settings in engineering units, converted by combiner_cfg
  real phase_bn;
  real delay_gain;
  real freq_gain;
  real lock_mag_value;
  real lock_phase_cycles;
  int lock_count;
  int unlock_count;


  // Fringe-rate error per input sample that the sub-block length allows, K_s T <= 1 / (8 f_err)
  function automatic real fringe_error_limit();
    return 1.0 / (8.0 * real'(1 << ks_log2) * real'(decim()));
  endfunction

  function automatic int combiner_freq_scale();
    return 0;
  endfunction

  function automatic bdg_cmb_cfg_t combiner_cfg(int w_a, int w_b);
    bdg_cmb_cfg_t cfg;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.d_ref = CMB_DREF_W'(d_ref);
    cfg.ks_log2 = 4'(ks_log2);
    cfg.kb_log2 = 4'(kb_log2);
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
    model.t0 = time_now + 64'(a_clock(reference_pair) - cycle + 1);
    model.tau0 = CMB_TAU_W'(longint'((b - real'(reference_pair - d_ref) + tau_error) * 65536.0));
    model.tau_rate = CMB_RATE_W'(longint'(src.tau_rate * per_clock * 281474976710656.0));
    model.theta0 = CMB_THETA_W'(longint'(wrap(src.theta(b) + theta_error) * 4294967296.0));
    model.fringe = CMB_RATE_W'(longint'(
        (src.fringe * (1.0 + src.tau_rate) + fringe_error) * per_clock * 281474976710656.0));
    return model;
  endfunction

  // Weights by the rule w_a^2 + w_b^2 = 1, w_b / w_a = sqrt of the branches' SNR ratio
  function automatic void rule_weights(real esn0_a_db, real esn0_b_db, output int w_a, output int w_b);
    real ratio;
    real a;
    ratio = 10.0 ** ((esn0_b_db - esn0_a_db) / 10.0);
    a = 1.0 / $sqrt(1.0 + ratio);
    w_a = int'(32768.0 * a + 0.5);
    w_b = int'(32768.0 * a * $sqrt(ratio) + 0.5);
  endfunction

