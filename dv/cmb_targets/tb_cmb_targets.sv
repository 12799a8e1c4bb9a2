// Combiner, front ends and acquisition unit for the combining targets, case by +case=NAME
module tb_cmb_targets;
  import bdg_pkg::*;
  import bdg_tb_pkg::*;
  import cmb_targets_pkg::*;

  localparam real ClockPeriod = 2.353;
  localparam int LineSamples = 16384;
  localparam int MaxFft = 1024;

  logic clk = 1'b0;
  logic rst_n;
  logic rx_rst_n;
  logic [TIME_W-1:0] time_now;
  always #(ClockPeriod / 2.0) clk = ~clk;

  // Ports
  logic a_tvalid;
  logic a_tready;
  logic [31:0] a_tdata;
  logic a_tuser;
  logic b_tvalid;
  logic b_tready;
  logic [31:0] b_tdata;
  logic b_tuser;

  logic fe_valid;
  logic [31:0] fe_a_data;
  logic [31:0] fe_b_data;
  logic fe_a_ready;
  logic fe_b_ready;

  bdg_fe_ctl_if fe_ctl ();
  bdg_fe_ctl_if fe_ctl_fe ();
  bdg_win_if win_a ();
  bdg_win_if win_b ();
  bdg_win_if win ();
  bdg_cmb_ctl_if cmb_ctl ();
  bdg_cmb_rec_if rec ();
  bdg_acq_if ring ();
  bdg_cfg_if acq_cfg ();
  bdg_evt_if acq_evt ();

  bdg_cmb #(
      .LINE_SAMPLES(LineSamples)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_rst_n          (rx_rst_n),
      .time_now          (time_now),
      .s_axis_iq_tvalid  (a_tvalid),
      .s_axis_iq_tready  (a_tready),
      .s_axis_iq_tdata   (a_tdata),
      .s_axis_iq_tuser   (a_tuser),
      .s_axis_iq_b_tvalid(b_tvalid),
      .s_axis_iq_b_tready(b_tready),
      .s_axis_iq_b_tdata (b_tdata),
      .s_axis_iq_b_tuser (b_tuser),
      .fe_valid          (fe_valid),
      .fe_a_data         (fe_a_data),
      .fe_b_data         (fe_b_data),
      .fe_ctl            (fe_ctl),
      .fe_ctl_fe         (fe_ctl_fe),
      .win_a             (win_a),
      .win_b             (win_b),
      .win               (win),
      .ctl               (cmb_ctl),
      .rec               (rec)
  );

  bdg_fe fe_a (
      .clk             (clk),
      .rst_n           (rx_rst_n),
      .s_axis_iq_tvalid(fe_valid),
      .s_axis_iq_tready(fe_a_ready),
      .s_axis_iq_tdata (fe_a_data),
      .ctl             (fe_ctl_fe),
      .win             (win_a)
  );

  bdg_fe fe_b (
      .clk             (clk),
      .rst_n           (rx_rst_n),
      .s_axis_iq_tvalid(fe_valid),
      .s_axis_iq_tready(fe_b_ready),
      .s_axis_iq_tdata (fe_b_data),
      .ctl             (fe_ctl_fe),
      .win             (win_b)
  );

  bdg_acq #(
      .MAX_FFT(MaxFft)
  ) acq (
      .clk  (clk),
      .rst_n(rst_n),
      .ring (ring),
      .cfg  (acq_cfg),
      .evt  (acq_evt)
  );

  `include "cmb_targets_bench.svh"

  // Trial settings, in input samples, cycles and dB
  real esn0_a_db;
  real esn0_b_db;
  real tau_true;
  real tau_rate_true;
  real fringe_true;
  real fringe_rate_true;
  real tau_model_error;
  real fringe_model_error;
  int ks_log2;
  int kb_log2;
  int lock_blocks_max;
  int settle_blocks;
  int measure_symbols;
  int segments;
  real limit_db;

  bdg_cmb_cfg_t cfg_now;

  function automatic real ratio();
    return 10.0 ** ((esn0_b_db - esn0_a_db) / 10.0);
  endfunction

  // Fringe-rate prediction error of 2 Hz at 425 MHz, in cycles per input sample
  function automatic real prediction_error();
    return 2.0 / 425.0e6 * real'(rate_den) / real'(rate_num);
  endfunction

  // Blocks from a block's last pair on win_a to the first pair its update turns: the update
  // clock after the last pair (221, or 207 with kb = 0), the input side's 7 clocks to the
  // rotator, and the pairs' way back to win_a through the line and the front end
  function automatic real update_lag();
    real clocks;
    real block_clocks;
    clocks = (kb_log2 == 0 ? 207.0 : 221.0) + 7.0 + real'(CMB_LATENCY) + 57.0 +
        real'((hb_enable ? 2 * cic_ratio - 1 : cic_ratio - 1) - output_centre(0)) *
        real'(rate_den) / real'(rate_num);
    block_clocks = real'(1 << (ks_log2 + kb_log2)) * decim() * real'(rate_den) / real'(rate_num);
    return clocks / block_clocks;
  endfunction

  // Results of the last trial
  real snr_a;
  real snr_b;
  real snr_c;
  real snr_worst_segment;
  real tau_first;
  real tau_last;
  longint burst_start;
  longint a0;

  // SNR of one stream's window samples at the symbol instants, from sample first on
  function automatic real stream_snr(const ref int si[$], const ref int sq[$], input int first,
                                     input int count, output int used);
    cmb_snr estimate = new();
    longint n;
    longint centre;
    longint k;
    real gain_re;
    real gain_im;
    int sps;
    sps = 2 * decim();
    for (int i = first; i < first + count && i < si.size(); i++) begin
      n = sow_n[measure_id] + i;
      centre = a0 + output_centre(n) - burst_start;
      if (centre < 0 || centre % sps != 0) continue;
      k = centre / sps;
      if (k >= src.bursts[0].re.size()) continue;
      estimate.add(real'(si[i]), real'(sq[i]), src.bursts[0].re[k], src.bursts[0].im[k]);
    end
    used = estimate.size();
    if (used < 100) return 0.0;
    return estimate.snr(gain_re, gain_im);
  endfunction

  // One run: reset, model, start, a training window until lock, then the measured window
  task automatic run_trial(int trial, int freq_scale);
    bdg_cmb_cfg_t cfg;
    int w_a;
    int w_b;
    int used;
    int blocks_at_lock;
    int blocks_start;
    longint margin;
    real ratio;
    real optimum;
    int per_segment;

    src = new(rng, real'(2 * decim()), 0.35);
    src.amp_a = src.amplitude(esn0_a_db);
    src.amp_b = src.amplitude(esn0_b_db);
    src.tau0 = tau_true;
    src.tau_rate = tau_rate_true;
    src.theta0 = rng.uniform();
    src.fringe = fringe_true;
    src.fringe_rate = fringe_rate_true;

    reset_all();
    rule_weights(esn0_a_db, esn0_b_db, w_a, w_b);
    cfg = combiner_cfg(w_a, w_b);
    cfg_now = cfg;
    cmb_ctl.cfg <= cfg;
    wait_pairs(64);
    load_model(channel_model(
               pairs + 4096, rng.uniform_range(-0.5, 0.5), tau_model_error, fringe_model_error));

    // Burst from a symbol instant that lands on an output sample, clear of what was sent
    wait_pairs(2 * mark_period);
    fe_start(CMB_SOURCE_SUM, freq_scale);
    repeat (CMB_LATENCY + 4) @(posedge clk);
    a0 = start_pair - d_ref;
    margin = a_next + longint'($ceil(bdg_dsp::abs_real(tau_true))) + 256;
    burst_start = a0 + output_centre(0);
    burst_start += ((margin - burst_start) / (2 * decim()) + 1) * (2 * decim());
    src.add_random(real'(burst_start),
                   (lock_blocks_max + settle_blocks + 2) * (1 << (ks_log2 + kb_log2)) / 2
                   + measure_symbols + 1000,
                   1, 0.0, 0.0);

    // Training window from the burst's arrival at the front ends
    while (a0 + output_centre(out_a) < burst_start + 64 * decim()) @(posedge clk);
    fe_open(1);
    blocks_start = blocks_now();
    while (!cmb_ctl.status.locked && blocks_now() - blocks_start < lock_blocks_max) @(posedge clk);
    checks++;
    if (!cmb_ctl.status.locked) begin
      fail($sformatf("trial %0d: no lock after %0d blocks", trial, blocks_now() - blocks_start));
      fe_close();
      return;
    end
    blocks_at_lock = blocks_now() - blocks_start;
    while (blocks_now() - blocks_start < blocks_at_lock + settle_blocks) @(posedge clk);
    fe_close();
    repeat (8) @(posedge clk);

    // Measured window
    win_a_i.delete();
    win_a_q.delete();
    win_b_i.delete();
    win_b_q.delete();
    win_c_i.delete();
    win_c_q.delete();
    measure_id = 2;
    theta_clear();
    sub_clear();
    sub_pairs = 1 << ks_log2;
    theta_on  = 1;
    fe_open(2);
    tau_first = src.tau(b_needed(pairs));
    wait_pairs(longint'(2 * measure_symbols) * decim());
    tau_last = src.tau(b_needed(pairs));
    fe_close();
    theta_on = 0;
    repeat (400) @(posedge clk);

    checks += 4;
    if (!records.exists(2)) fail($sformatf("trial %0d: no record for the measured window", trial));
    else if (records[2].source != CMB_SOURCE_SUM || !records[2].locked || records[2].fallback ||
             records[2].align_err || records[2].delay_err)
      fail($sformatf(
           "trial %0d: measured window's record: source %0d locked %0d fallback %0d align_err %0d delay_err %0d",
           trial,
           records[2].source,
           records[2].locked,
           records[2].fallback,
           records[2].align_err,
           records[2].delay_err
           ));
    if (win_c_i.size() != win_a_i.size() || win_b_i.size() != win_a_i.size())
      fail($sformatf(
           "trial %0d: window samples A %0d, B %0d, combined %0d",
           trial,
           win_a_i.size(),
           win_b_i.size(),
           win_c_i.size()
           ));
    if (src.clipped > 0) fail($sformatf("trial %0d: %0d input rails clipped", trial, src.clipped));

    // Branch and combined SNR over the whole window, then by segments
    snr_a = stream_snr(win_a_i, win_a_q, 0, win_a_i.size(), used);
    snr_b = stream_snr(win_b_i, win_b_q, 0, win_b_i.size(), used);
    snr_c = stream_snr(win_c_i, win_c_q, 0, win_c_i.size(), used);
    ratio = 10.0 ** ((esn0_b_db - esn0_a_db) / 10.0);
    optimum = snr_a * (1.0 + ratio);
    snr_worst_segment = 1.0e9;
    per_segment = win_c_i.size() / segments;
    for (int s = 0; s < segments; s++) begin
      real a_part;
      real c_part;
      int  used_part;
      a_part = stream_snr(win_a_i, win_a_q, s * per_segment, per_segment, used_part);
      c_part = stream_snr(win_c_i, win_c_q, s * per_segment, per_segment, used_part);
      if (to_db(c_part) - to_db(a_part * (1.0 + ratio)) < snr_worst_segment)
        snr_worst_segment = to_db(c_part) - to_db(a_part * (1.0 + ratio));
    end
    $display(
        "trial %0d: tau %0.3f samples (rate %0.3g, %0.3f to %0.3f in the measured window), fringe %0.4g cycles/sample (rate %0.3g), locked after %0d blocks, %0d symbols measured",
        trial, tau_true, tau_rate_true, tau_first, tau_last, fringe_true, fringe_rate_true,
        blocks_at_lock, used);
    $display(
        "trial %0d: SNR A %0.2f dB, B %0.2f dB, combined %0.2f dB, optimum %0.2f dB (A x %0.3f), combined - optimum %0.2f dB, worst of %0d segments %0.2f dB",
        trial, to_db(snr_a), to_db(snr_b), to_db(snr_c), to_db(optimum), 1.0 + ratio, to_db(snr_c
        ) - to_db(optimum), segments, snr_worst_segment);
    $display(
        "trial %0d: model errors tau %0.3f samples, fringe %0.3g cycles/sample; freq_corr %0.3g cycles/sample, tau %0.3f samples against %0.3f",
        trial, tau_model_error, fringe_model_error,
        real'(cmb_ctl.status.freq_corr) / 281474976710656.0 * real'(rate_den) / real'(rate_num),
        real'(cmb_ctl.status.tau) / 65536.0, b_needed(pairs) - real'(pairs - d_ref));
    if (theta_count > 0)
      $display(
          "trial %0d: theta error over %0d samples: mean %0.4f cycles, rms %0.4f cycles, largest excursion %0.3f cycles",
          trial,
          theta_count,
          theta_sum / theta_count,
          $sqrt(
              theta_sum_sq / theta_count - (theta_sum / theta_count) ** 2
          ),
          theta_worst
      );
    checks++;
    if (used < measure_symbols / 2)
      fail($sformatf("trial %0d: only %0d symbols measured", trial, used));
    checks++;
    if (to_db(snr_c) < to_db(optimum) - limit_db)
      fail($sformatf(
           "trial %0d: combined SNR %0.2f dB, more than %0.1f dB below the optimum %0.2f dB",
           trial,
           to_db(
               snr_c
           ),
           limit_db,
           to_db(
               optimum
           )
           ));
    if (segments > 1) begin
      checks++;
      if (snr_worst_segment < -limit_db)
        fail($sformatf(
             "trial %0d: a segment's combined SNR is %0.2f dB from its optimum, beyond %0.1f dB",
             trial,
             snr_worst_segment,
             limit_db
             ));
    end
    measure_id = -1;
  endtask

  `include "cmb_targets_cfg.svh"
  `include "cmb_targets_acq.svh"

  string case_name;
  int trials;

  initial begin
    longint unsigned seed;
    int freq_scale;
    real tau_limit;
    real fringe_limit;

    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    fe_idle();
    cmb_ctl.cfg = '0;
    cmb_ctl.model = '0;
    cmb_ctl.model_load = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    if (!$value$plusargs("case=%s", case_name)) case_name = "gain";
    if (!$value$plusargs("trials=%d", trials)) trials = 1;
    if (!$value$plusargs("esn0_a=%f", esn0_a_db)) esn0_a_db = -3.0;
    if (!$value$plusargs("esn0_b=%f", esn0_b_db)) esn0_b_db = esn0_a_db;
    if (!$value$plusargs("symbols=%d", measure_symbols)) measure_symbols = 20000;
    if (!$value$plusargs("segments=%d", segments)) segments = 1;
    if (!$value$plusargs("limit_db=%f", limit_db)) limit_db = 0.5;
    if (!$value$plusargs("ks_log2=%d", ks_log2)) ks_log2 = 8;
    if (!$value$plusargs("kb_log2=%d", kb_log2)) kb_log2 = 2;
    if (!$value$plusargs("lock_blocks=%d", lock_blocks_max)) lock_blocks_max = 64;
    if (!$value$plusargs("settle_blocks=%d", settle_blocks)) settle_blocks = 16;
    if (!$value$plusargs("rate_num=%d", rate_num)) rate_num = 8;
    if (!$value$plusargs("rate_den=%d", rate_den)) rate_den = 17;
    if (!$value$plusargs("cic_ratio=%d", cic_ratio)) cic_ratio = 1;
    if (!$value$plusargs("skew=%d", skew)) skew = int'(rng.range(0, 128)) - 64;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 20_000_000;
    if (!$value$plusargs("phase_bn=%f", phase_bn)) phase_bn = 0.05;
    if (!$value$plusargs("freq_gain=%f", freq_gain)) freq_gain = 0.05;
    if (!$value$plusargs("delay_gain=%f", delay_gain)) delay_gain = 0.1;
    if (!$value$plusargs("lock_mag=%d", lock_mag)) lock_mag = 1024;
    if (!$value$plusargs("lock_phase=%f", lock_phase_cycles)) lock_phase_cycles = 0.125;
    if (!$value$plusargs("lock_count=%d", lock_count)) lock_count = 4;
    if (!$value$plusargs("unlock_count=%d", unlock_count)) unlock_count = 4;
    first_order = $test$plusargs("first_order");
    hb_enable = 1'b1;

    prof_cfg = new();
    prof_cfg.cic_ratio = cic_ratio;
    prof_cfg.hb_enable = hb_enable;
    prof_cfg.input_rate = 100.0e6;
    prof_cfg.symbol_rate = prof_cfg.input_rate / real'(2 * decim());
    prof_cfg.cic_shift = 0;
    while (real'(cic_ratio) ** 5 / (2.0 ** prof_cfg.cic_shift) > 1.0) prof_cfg.cic_shift++;
    prof_cfg.cic_gain = int'(65536.0 * (2.0 ** prof_cfg.cic_shift) / (real'(cic_ratio) ** 5));
    if (prof_cfg.cic_gain > 65535) prof_cfg.cic_gain = 65535;
    prof_cfg.design_fir();
    freq_scale = combiner_freq_scale();

    // Delay and fringe ranges: what the line serves around D_ref, and the fringe register's
    tau_limit = real'(d_ref) - 256.0;
    fringe_limit = 0.9 * 2147483647.0 / 281474976710656.0 * real'(rate_den) / real'(rate_num);
    $display("case %s, seed %0d, B skew %0d clocks, %0d/%0d beats per clock, decimation %0d",
             case_name, seed, skew, rate_num, rate_den, decim());

    case (case_name)
      // Combining gain with tau and the fringe rate drawn over their ranges
      "gain": begin
        real worst;
        worst = 1.0e9;
        for (int trial = 0; trial < trials; trial++) begin
          tau_true = rng.uniform_range(-tau_limit, tau_limit);
          tau_rate_true = rng.uniform_range(-1.0e-9, 1.0e-9);
          fringe_true = rng.uniform_range(-fringe_limit, fringe_limit);
          fringe_rate_true = 0.0;
          tau_model_error = rng.uniform_range(-0.5, 0.5) * decim();
          fringe_model_error = rng.uniform_range(-1.0, 1.0) * prediction_error();
          run_trial(trial, freq_scale);
          if (to_db(snr_c) - to_db(snr_a * (1.0 + ratio())) < worst)
            worst = to_db(snr_c) - to_db(snr_a * (1.0 + ratio()));
        end
        $display(
            "combining gain: branches at %0.1f and %0.1f dB, %0d trials, worst combined - optimum %0.2f dB, limit -%0.1f dB",
            esn0_a_db, esn0_b_db, trials, worst, limit_db);
      end

      // Phase jitter at block ends for the NumPy check, with the cross-correlation's SNR
      "jitter": begin
        string path;
        int handle;
        real s;
        real per_pair;
        tau_true = rng.uniform_range(-tau_limit, tau_limit);
        tau_rate_true = 0.0;
        fringe_true = rng.uniform_range(-fringe_limit, fringe_limit);
        fringe_rate_true = 0.0;
        tau_model_error = 0.0;
        fringe_model_error = 0.0;
        run_trial(0, freq_scale);
        s = sub_snr_measured();
        // Branch SNR per pair, equal for both, that gives the measured sub-block SNR
        per_pair = (s + $sqrt(s * s + real'(1 << ks_log2) * s)) / real'(1 << ks_log2);
        $display(
            "jitter: %0d block-end samples, sub-block SNR %0.2f measured over %0d sub-blocks (%0.4f per pair and branch), kp %0.5f ki %0.6f fk %0.4f",
            theta_blocks.size(), s, sub_blocks, per_pair, kp_value, ki_value, freq_gain);
        if (!$value$plusargs("jitter_out=%s", path)) path = "cmb_jitter.txt";
        handle = $fopen(path, "w");
        checks++;
        if (handle == 0) fail($sformatf("cannot write %s", path));
        else begin
          $fdisplay(handle,
                    "# ks %0d kb %0d snr_a %0.6f snr_b %0.6f kp %0.8f ki %0.8f fk %0.8f lag %0.6f",
                    ks_log2, kb_log2, per_pair, per_pair,
                    real'(cfg_now.phase_kp.mant) / 2.0 ** cfg_now.phase_kp.shift,
                    real'(cfg_now.phase_ki.mant) / 2.0 ** cfg_now.phase_ki.shift,
                    real'(cfg_now.freq_k.mant) / 2.0 ** cfg_now.freq_k.shift, update_lag());
          foreach (theta_blocks[k]) $fdisplay(handle, "%0.8f", theta_blocks[k]);
          $fclose(handle);
        end
        checks++;
        if (theta_blocks.size() < 500)
          fail($sformatf("only %0d blocks measured", theta_blocks.size()));
      end

      // 10 ksym/s with a fringe-rate error of 2 Hz, run at a faster clock with the same error
      // per front-end sample
      "low_rate": begin
        tau_true = rng.uniform_range(-tau_limit, tau_limit);
        tau_rate_true = 0.0;
        fringe_true = rng.uniform_range(-fringe_limit, fringe_limit);
        fringe_rate_true = 0.0;
        tau_model_error = rng.uniform_range(-0.5, 0.5) * decim();
        fringe_model_error = (rng.bit1() ? 2.0 : -2.0) / (2.0 * 10.0e3) / real'(decim());
        $display(
            "low rate: fringe-rate error %0.3g cycles per input sample, %0.3g per front-end sample",
            fringe_model_error, fringe_model_error * decim());
        run_trial(0, freq_scale);
      end

      // tau crossing zero at the largest delay rate, the fringe rate changing, over a long window
      "tracking": begin
        real run_samples;
        run_samples = real'(2 * measure_symbols + 4 * (1 << (ks_log2 + kb_log2))) * decim() +
            4.0 * mark_period + 2.0 * LineSamples;
        tau_rate_true = (rng.bit1() ? 1.0 : -1.0) * 0.95 * 2147483647.0 / 281474976710656.0 *
            real'(rate_den) / real'(rate_num);
        tau_true = -tau_rate_true * (real'(d_ref) + 0.6 * run_samples);
        fringe_true = rng.uniform_range(-0.5 * fringe_limit, 0.5 * fringe_limit);
        fringe_rate_true = (rng.bit1() ? 1.0 : -1.0) * 0.5 * 2147483647.0 / 281474976710656.0 *
            real'(rate_den) / real'(rate_num) / run_samples;
        tau_model_error = 0.0;
        fringe_model_error = 0.0;
        $display(
            "tracking: tau %0.3f samples at rate %0.3g per sample, fringe %0.3g changing by %0.3g per sample^2",
            tau_true, tau_rate_true, fringe_true, fringe_rate_true);
        run_trial(0, freq_scale);
        checks++;
        if (theta_worst > 0.5)
          fail($sformatf(
               "cycle slip: theta's error moved by %0.3f cycles from where it started", theta_worst
               ));
        checks++;
        if (tau_first * tau_last > 0.0)
          fail($sformatf(
               "tau did not cross zero in the measured window (%0.3f to %0.3f)", tau_first, tau_last
               ));
      end
      "acq":   run_acq_case();
      default: fail($sformatf("unknown case %s", case_name));
    endcase

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
