// Tests of the combiner unit testbench, included in bdg_cmb_tb

task automatic test_a_path();
  int lengths[3] = '{300, 500, 700};
  source.random_data = 1;
  traffic = 1;
  // D_ref = 0 straight through
  rate_percent = 45;
  for (int k = 0; k < 2; k++) run_window(CMB_SOURCE_A, lengths[k]);
  // D_ref above zero, written between windows, then one written while a window is open
  write_dref(37);
  run_window(CMB_SOURCE_A, 400);
  start_run(CMB_SOURCE_A);
  wait_clocks(80);
  open_window();
  wait_clocks(150);
  write_dref(500);
  wait_clocks(150);
  close_window(1);
  wait_clocks(200);
  rate_percent = 30;
  hold_a = 40;
  run_window(CMB_SOURCE_A, 600);

  // Windows that touch, with a D_ref written while the first is open
  start_run(CMB_SOURCE_A);
  wait_clocks(80);
  open_window();
  wait_clocks(200);
  write_dref(120);
  fe_ctl.close <= 1'b1;
  fe_ctl.open <= 1'b1;
  fe_ctl.open_id <= 8'(next_id);
  @(posedge clk);
  fe_ctl.close <= 1'b0;
  fe_ctl.open  <= 1'b0;
  next_id = (next_id + 1) % 256;
  wait_clocks(200);
  // An open while a window is open cuts it, and D_ref waits
  write_dref(60);
  open_window();
  wait_clocks(200);
  // Control's cut at a start, close_cut alone, then the next open
  write_dref(90);
  fe_ctl.close_cut <= 1'b1;
  start_run(CMB_SOURCE_A);
  fe_ctl.close_cut <= 1'b0;
  wait_clocks(80);
  open_window();
  wait_clocks(200);
  close_window(0);
  traffic = 0;
  wait_clocks(300);
  check_windows();
  check(windows.size() == 9, $sformatf("%0d windows closed, expected 9", windows.size()));
  check(a_errors == 0, $sformatf("%0d A samples differ", a_errors));
  check(pairs > 1000, $sformatf("only %0d pairs", pairs));
endtask

// Instant of the next mark at least ahead instants on
function automatic longint next_mark(longint ahead);
  longint n = instant + ahead;
  return n + (mark_period - n % mark_period) % mark_period;
endfunction

task automatic wait_instants(longint count);
  longint last = instant + count;
  while (instant < last) @(posedge clk);
endtask

task automatic test_align();
  source.random_data = 1;
  write_dref(40);
  traffic = 1;
  rate_percent = 40;
  mark_period = 100;
  delay_a = 0;
  delay_b = 58;
  hold_b = 25;
  wait_instants(150);
  set_enable(1);
  // B behind A by about 58 clocks aligns at the first mark pair
  wait_instants(250);
  check(cmb_ctl.status.aligned === 1'b1, "B not aligned after two mark pairs");
  run_window(CMB_SOURCE_B, 500);
  // A B mark one sample late
  b_mark_moved.push_back(next_mark(20));
  wait_instants(250);
  check(cmb_ctl.status.aligned === 1'b1, "B not realigned after a bad mark");
  // B drops three samples, so its next mark lands on another index
  b_skip = 3;
  wait_instants(250);
  // B sends 70 extra beats and runs out of reach of A
  b_extra = 70;
  wait_instants(250);
  // B stops for 100 samples
  b_on = 0;
  wait_instants(100);
  b_on = 1;
  wait_instants(250);
  check(cmb_ctl.status.aligned === 1'b1, "B not realigned after a pause");
  // B ahead of A, realigned after a disable and enable in mid-window
  delay_a = 60;
  delay_b = 0;
  start_run(CMB_SOURCE_B);
  wait_clocks(80);
  open_window();
  wait_clocks(100);
  set_enable(0);
  wait_clocks(100);
  set_enable(1);
  wait_clocks(200);
  close_window(0);
  wait_instants(250);
  check(cmb_ctl.status.aligned === 1'b1, "B not aligned ahead of A");
  run_window(CMB_SOURCE_B, 500);
  traffic = 0;
  wait_clocks(300);
  check_windows();
  check(ref_in.align_errors >= 4, $sformatf(
        "the stimulus made %0d alignment errors, expected 4 or more", ref_in.align_errors));
  check(ref_in.alignments >= 6, $sformatf(
        "the stimulus made %0d alignments, expected 6 or more", ref_in.alignments));
  check(b_pairs > 1000, $sformatf("only %0d pairs with B", b_pairs));
  summary("cmb align");
endtask

// Drift of B against A, from the reference, in the clock just stepped
bit drift_watch = 0;
longint drift_low = 0;
longint drift_high = 0;
int drift_pulses = 0;

always @(negedge clk) begin
  if (drift_watch && rx_rst_n) begin
    longint drift;
    drift = ref_in.wb + ref_in.off - ref_in.wa;
    if (ref_in.aligned_now && !ref_in.err_next) begin
      if (drift < drift_low) drift_low = drift;
      if (drift > drift_high) drift_high = drift;
    end
    drift_pulses += int'(cmb_ctl.evt.align_err === 1'b1);
  end
end

function automatic void check_drift_error(int count);
  check(ref_in.align_errors == count && align_err_count == count, $sformatf(
        "%0d alignment errors expected, the reference found %0d", count, ref_in.align_errors));
  check(ref_in.last_error == "B index out of reach", $sformatf(
        "the last alignment error was %s, not the drift", ref_in.last_error));
  check(drift_pulses == count, $sformatf("%0d align_err pulses, expected %0d", drift_pulses, count
        ));
  check(cmb_ctl.status.aligned === 1'b0, "B still aligned after the drift");
endfunction

// Drift beyond 64 samples with no marks after the alignment, so only the drift rule can fire
task automatic test_drift();
  source.random_data = 1;
  write_dref(40);
  set_enable(1);
  rate_percent = 40;
  delay_b = 20;
  mark_period = 100;
  drift_watch = 1;
  traffic = 1;

  // Marks on instant 0 only
  wait_instants(50);
  mark_period = 1_000_000_000;
  check(cmb_ctl.status.aligned === 1'b1, "B not aligned at the first mark pair");
  wait_instants(100);

  // B pauses for 30 samples, then for 40 more, and falls behind past -64
  b_on = 0;
  wait_instants(30);
  b_on = 1;
  wait_instants(150);
  check(ref_in.align_errors == 0 && drift_pulses == 0, "alignment error with B within 64 behind");
  check(drift_low <= -30, $sformatf("B only %0d behind after a pause of 30", -drift_low));
  check(cmb_ctl.status.aligned === 1'b1, "B unaligned within 64 behind");
  b_on = 0;
  wait_instants(40);
  b_on = 1;
  wait_instants(100);
  check_drift_error(1);
  check(drift_low == -64, $sformatf("lowest drift %0d while aligned, expected -64", drift_low));

  // One mark pair realigns B
  begin
    longint pair_at;
    mark_period = 100;
    pair_at = next_mark(20);
    wait_instants(pair_at + 1 - instant);
    mark_period = 1_000_000_000;
  end
  wait_instants(60);
  check(cmb_ctl.status.aligned === 1'b1 && ref_in.alignments == 2, "B not realigned");
  drift_low = 0;
  drift_high = 0;

  // 40 extra B beats, then A pauses for 150 clocks, and B runs ahead past 64
  b_extra = 40;
  wait_instants(150);
  check(ref_in.align_errors == 1 && drift_pulses == 1, "alignment error with B within 64 ahead");
  check(drift_high >= 25, $sformatf("B only %0d ahead after 40 extra beats", drift_high));
  check(cmb_ctl.status.aligned === 1'b1, "B unaligned within 64 ahead");
  delay_a = 150;
  wait_clocks(300);
  check_drift_error(2);
  check(drift_high == 64, $sformatf("highest drift %0d while aligned, expected 64", drift_high));
  traffic = 0;
  wait_clocks(300);
  summary("cmb drift");
endtask

// ---------------------------------------------------------------------------
// Delay and fringe models
// ---------------------------------------------------------------------------

// A model set from tau in input samples, its rate per clock, theta in cycles and the
// fringe in cycles per clock, with its epoch at the present time
function automatic bdg_cmb_model_t make_model(real tau, real tau_rate, real theta, real fringe);
  bdg_cmb_model_t model;
  model.tau0 = CMB_TAU_W'($rtoi($floor(tau * 65536.0 + 0.5)));
  model.tau_rate = CMB_RATE_W'($rtoi($floor(tau_rate * 281474976710656.0 + 0.5)));
  model.theta0 = CMB_THETA_W'(longint'($floor((theta - $floor(theta)) * 4294967296.0)));
  model.fringe = CMB_RATE_W'($rtoi($floor(fringe * 281474976710656.0 + 0.5)));
  model.t0 = time_now;
  return model;
endfunction

// As ctl does it: the pulse at once between windows, else in the clock of the close
task automatic load_model(bdg_cmb_model_t model);
  if (ctl_window) begin
    load_pending = 1;
    load_set = model;
    return;
  end
  cmb_ctl.model <= model;
  cmb_ctl.model_load <= 1'b1;
  @(posedge clk);
  cmb_ctl.model_load <= 1'b0;
endtask

task automatic test_model();
  bdg_cmb_model_t model;
  source.random_data = 1;
  traffic = 1;
  rate_percent = 40;
  mark_period = 100;
  delay_b = 20;
  write_dref(200);
  set_enable(1);
  wait_instants(250);
  check_status = 1;
  // Models read back each clock, loaded between windows and while one is open
  load_model(make_model(3.25, 2.0e-6, 0.3, 3.0e-6));
  run_window(CMB_SOURCE_B, 400);
  load_model(make_model(-7.5, -1.5e-6, 0.9, -4.0e-6));
  wait_clocks(200);
  start_run(CMB_SOURCE_B);
  wait_clocks(80);
  open_window();
  wait_clocks(100);
  // Registers written while the window is open reach the pulse at its close
  load_model(make_model(11.0, 0.0, 0.5, 0.0));
  wait_clocks(150);
  close_window(0);
  wait_clocks(300);
  // tau beyond both ends of the line
  load_model(make_model(250.0, 0.0, 0.1, 0.0));
  run_window(CMB_SOURCE_B, 200);
  load_model(make_model(-real'(LINE_SAMPLES), 0.0, 0.7, 0.0));
  run_window(CMB_SOURCE_B, 200);
  load_model(make_model(0.0, 0.0, 0.0, 0.0));
  wait_clocks(200);
  traffic = 0;
  wait_clocks(300);
  check_windows();
  check(ref_in.delay_errors > 0, "the stimulus made no delay error");
  check(status_errors == 0, $sformatf("%0d status mismatches", status_errors));
  summary("cmb model");
endtask

// The reference's fixed-point Farrow and rotator against floating point
function automatic void check_recipes();
  real worst_farrow = 0.0;
  real worst_rotator = 0.0;
  for (int k = 0; k < 2000; k++) begin
    int x[4];
    longint mu = longint'(rng.range(0, 65535));
    real ideal;
    real error;
    logic [31:0] turned;
    logic [31:0] phase = 32'(rng.next());
    real angle = -TWO_PI * real'(phase) / 4294967296.0;
    foreach (x[n]) x[n] = int'(rng.range(0, 40000)) - 20000;
    ideal = bdg_cmb_fixed::lagrange(x[0], x[1], x[2], x[3], real'(mu) / 65536.0);
    error = real'(ref_in.farrow(x[0], x[1], x[2], x[3], mu)) - ideal;
    if (error < 0.0) error = -error;
    if (error > worst_farrow) worst_farrow = error;
    check(ref_in.farrow(x[0], x[1], x[2], x[3], 0) == x[1], "Farrow at mu = 0");
    turned = ref_in.rotate(x[0], x[1], phase);
    ideal  = (x[0] * $cos(angle) - x[1] * $sin(angle)) * 32767.0 / 32768.0;
    error  = real'(rail_i(turned)) - ideal;
    if (error < 0.0) error = -error;
    if (error > worst_rotator) worst_rotator = error;
    check(ref_in.rotate(x[0], x[1], 0) == pack_iq(
          sat(
              (longint'(x[0]) * 32767 + 16384) >>> 15, 16
          ),
          sat(
              (longint'(x[1]) * 32767 + 16384) >>> 15, 16)
          ), "rotator at P = 0");
  end
  $display("reference Farrow within %0.2f LSB of the cubic, rotator within %0.2f LSB",
           worst_farrow, worst_rotator);
  check(worst_farrow < 2.0 && worst_rotator < 3.0, "the reference's recipes are off");
endfunction

// Farrow and rotator: random B, fractional delays and phases over several model sets
task automatic test_farrow();
  check_recipes();
  source.random_data = 1;
  traffic = 1;
  rate_percent = 45;
  mark_period = 100;
  delay_b = 10;
  write_dref(40);
  wait_clocks(4);
  set_enable(1);
  wait_instants(250);
  for (int k = 0; k < 8; k++) begin
    real tau = rng.uniform_range(-30.0, 30.0);
    load_model(
        make_model(
        tau, rng.uniform_range(-7.0e-6, 7.0e-6), rng.uniform(), rng.uniform_range(-7.0e-6, 7.0e-6)
        ));
    wait_clocks(400);
  end
  traffic = 0;
  wait_clocks(100);
  check(b_pairs > 1000, $sformatf("only %0d pairs with B", b_pairs));
  check(ref_in.delay_errors == 0, "delay error inside the line");
  summary("cmb farrow");
endtask

// ---------------------------------------------------------------------------
// Resets
// ---------------------------------------------------------------------------

// Beats on both ports in every clock around a release
int rate_saved;

task automatic dense_traffic(bit on);
  if (on) begin
    rate_saved   = rate_percent;
    rate_percent = 100;
    hold_a       = 0;
    wait_clocks(2);
  end else begin
    wait_clocks(2);
    rate_percent = rate_saved;
  end
endtask

task automatic test_reset();
  bdg_cmb_cfg_t cfg;
  longint beats_before;
  source.random_data = 1;
  traffic = 1;
  rate_percent = 40;
  mark_period = 100;
  delay_b = 25;
  write_dref(30);
  set_enable(1);
  wait_instants(250);
  load_model(make_model(2.5, 1.0e-6, 0.25, 2.0e-6));
  check_status = 1;

  // Receive reset in a window, released with beats in its first clock
  start_run(CMB_SOURCE_B);
  wait_clocks(80);
  open_window();
  wait_clocks(200);
  beats_before = first_clock_beats;
  rx_rst_n <= 1'b0;
  wait_clocks(RX_RESET_CYCLES - 2);
  dense_traffic(1);
  rx_rst_n <= 1'b1;
  // A new D_ref and a model load in the first clock after the receive reset
  cmb_ctl.cfg.d_ref <= 16'd45;
  cmb_ctl.model <= make_model(5.5, -2.0e-6, 0.1, 1.0e-6);
  cmb_ctl.model_load <= 1'b1;
  @(posedge clk);
  cmb_ctl.model_load <= 1'b0;
  dense_traffic(0);
  check(first_clock_beats == beats_before + 1, "no A beat taken in the first clock after rx_rst_n");
  check(cmb_ctl.status.aligned === 1'b0, "B aligned after a receive reset");
  wait_instants(250);
  check(cmb_ctl.status.aligned === 1'b1, "B not realigned after a receive reset");
  run_window(CMB_SOURCE_B, 300);

  // Full reset in mid-traffic, with settings and a model load in the first clock after it
  cfg = cmb_ctl.cfg;
  rst_n <= 1'b0;
  rx_rst_n <= 1'b0;
  cmb_ctl.cfg <= '0;
  cmb_ctl.model <= '0;
  check_status = 0;
  wait_clocks(2);
  dense_traffic(1);
  beats_before = first_clock_beats;
  rst_n <= 1'b1;
  cmb_ctl.cfg <= cfg;
  cmb_ctl.model <= make_model(-1.75, 0.0, 0.6, -1.0e-6);
  cmb_ctl.model_load <= 1'b1;
  @(posedge clk);
  cmb_ctl.model_load <= 1'b0;
  rx_rst_n <= 1'b1;
  check_status = 1;
  dense_traffic(0);
  check(first_clock_beats == beats_before + 1, "no A beat taken in the first clock after reset");
  wait_instants(250);
  check(cmb_ctl.status.aligned === 1'b1, "B not aligned after a full reset");
  run_window(CMB_SOURCE_B, 300);
  traffic = 0;
  wait_clocks(300);
  check_windows();
  check(status_errors == 0, $sformatf("%0d status mismatches", status_errors));
  summary("cmb reset");
endtask

// ---------------------------------------------------------------------------
// Loops, lock, weights and sources
// ---------------------------------------------------------------------------

function automatic bdg_gain_t gain(int mant, int shift);
  bdg_gain_t value;
  value.mant  = 16'(mant);
  value.shift = 6'(shift);
  return value;
endfunction

// One instant every 5 clocks, so the front ends give 0.2 pairs per clock
localparam int PAIR_PERIOD = 5;
localparam real TRUE_TAU = 3.4;

// A burst common to both antennas, B late by TRUE_TAU samples, turned by a phase that
// follows the fringe, both branches well above their noise
task automatic signal_setup();
  bdg_cmb_cfg_t cfg = default_cfg();
  source.set_tones(8, 0.12, 12000.0);
  source.noise_a = 600.0;
  source.noise_b = 600.0;
  source.gain_b = 1.0;
  true_tau = TRUE_TAU;
  true_turn0 = 0.3;
  true_fringe = 3.0e-6;
  instant_period = PAIR_PERIOD;
  mark_period = 100;
  delay_b = 20;
  hold_b = 25;
  cmb_prof.decim = 13'd1;
  // F = 0.2 fe samples per clock: e = 2, m = 0.2 x 2^14
  cmb_prof.freq_scale = {4'd2, 12'd3277};
  cfg.enable = 1'b1;
  cfg.d_ref = 16'd24;
  cfg.ks_log2 = 4'd4;
  cfg.kb_log2 = 4'd2;
  cfg.phase_kp = gain(1, 2);
  cfg.phase_ki = gain(1, 6);
  cfg.freq_k = gain(1, 10);
  cfg.delay_k = gain(1, 0);
  cfg.lock_mag = 16'd1024;
  cfg.lock_phase = 16'd6554;
  cfg.lock_count = 8'd3;
  cfg.unlock_count = 8'd2;
  cfg.w_a = 16'd23170;
  cfg.w_b = 16'd23170;
  cmb_ctl.cfg <= cfg;
  traffic = 1;
  loops_frozen = 0;
  learn_on = 1;
  check_lock = 1;
  check_block_timing = 1;
  check_steps_on = 1;
  wait_instants(250);
endtask

// Errors of the effective values against the truth, in samples and cycles
function automatic real tau_error();
  return real'(cmb_ctl.status.tau) / 65536.0 - true_tau;
endfunction

function automatic real theta_error();
  real truth = true_turn0 + true_fringe * real'(time_now);
  return cmb_source::wrap(real'(cmb_ctl.status.theta) / 4294967296.0 - truth);
endfunction

function automatic real fringe_error();
  real model = real'(cmb_ctl.model.fringe) / 281474976710656.0;
  return model + real'(cmb_ctl.status.freq_corr) / 281474976710656.0 - true_fringe;
endfunction

// Loop state every 2,000 clocks with +trace
always @(posedge clk) begin
  if (trace && loops_frozen == 0 && cycle % 2000 == 0)
    $display(
        "clock %0d: tau %0d (error %0.3f) theta error %0.4f freq_corr %0d fringe error %0.2e locked %b",
        cycle,
        cmb_ctl.status.tau,
        tau_error(),
        theta_error(),
        cmb_ctl.status.freq_corr,
        fringe_error(),
        cmb_ctl.status.locked
    );
end

task automatic long_window(bdg_cmb_source_e use_source, int clocks);
  start_run(use_source);
  wait_clocks(80);
  open_window();
  wait_clocks(clocks);
  close_window(0);
  wait_clocks(20);
endtask

// A SUM window of the given length, and the mean errors over its last 5,000 clocks
task automatic pull_in(int clocks, output real tau, output real theta, output real fringe);
  tau = 0.0;
  theta = 0.0;
  fringe = 0.0;
  fork
    long_window(CMB_SOURCE_SUM, clocks);
    begin
      wait_clocks(80 + clocks - 5000);
      repeat (50) begin
        tau += tau_error() / 50.0;
        theta += theta_error() / 50.0;
        fringe += fringe_error() / 50.0;
        wait_clocks(100);
      end
    end
  join
endtask

task automatic test_loops();
  real tau_start;
  real theta_start;
  int  quiet_before;
  real tau_mean;
  real theta_mean;
  real fringe_mean;
  signal_setup();
  // Model off by 0.6 samples, 0.03 cycles and 2e-6 cycles per clock
  load_model(
      make_model(
      TRUE_TAU - 0.6, 0.0, true_turn0 + true_fringe * real'(time_now) - 0.03, true_fringe - 2.0e-6
      ));
  wait_clocks(20);
  tau_start   = tau_error();
  theta_start = theta_error();
  pull_in(25000, tau_mean, theta_mean, fringe_mean);
  $display(
      "cmb loops: tau error %0.3f -> %0.3f samples, theta error %0.3f -> %0.3f cycles, fringe error %0.2e cycles per clock (means of the last 5,000 clocks)",
      tau_start, tau_mean, theta_start, theta_mean, fringe_mean);
  check(tau_mean < 0.1 && tau_mean > -0.1, $sformatf(
        "tau error %0.3f samples after pull-in", tau_mean));
  check(theta_mean < 0.02 && theta_mean > -0.02, $sformatf(
        "theta error %0.3f cycles after pull-in", theta_mean));
  check(fringe_mean < 0.5e-6 && fringe_mean > -0.5e-6, $sformatf(
        "fringe error %0.2e cycles per clock after pull-in", fringe_mean));
  check(cmb_ctl.status.locked === 1'b1 && blocks.locked, "not locked after pull-in");

  // Noise alone on B: the blocks without signal leave the corrections where they are (each
  // update's steps are checked), and the lock goes
  source.gain_b = 0.0;
  wait_clocks(500);
  quiet_before = blocks.blocks - blocks.signal_blocks;
  long_window(CMB_SOURCE_SUM, 6000);
  check(blocks.blocks - blocks.signal_blocks - quiet_before >= 10, $sformatf(
        "only %0d blocks without signal on noise alone",
        blocks.blocks - blocks.signal_blocks - quiet_before
        ));
  check(cmb_ctl.status.locked === 1'b0, "still locked on noise alone");

  // The signal returns and the combiner locks again without a model load
  source.gain_b = 1.0;
  long_window(CMB_SOURCE_SUM, 8000);
  check(cmb_ctl.status.locked === 1'b1, "not locked again after the signal returned");
  traffic = 0;
  wait_clocks(300);
  check_blocks();
  check_windows();
  summary("cmb loops");
endtask

function automatic void check_blocks();
  $display(
      "blocks: %0d updated (%0d with signal, %0d good, %0d uncertain), %0d cancelled, %0d dropped, %0d pairs lost, %0d lock and %0d unlock events",
      blocks.blocks, blocks.signal_blocks, blocks.good_blocks, blocks.uncertain, blocks.cancelled,
      blocks.dropped, blocks.lost, blocks.lock_events, blocks.unlock_events);
  check(!check_lock || blocks.uncertain == 0,
        "a block's phase too close to the lock limit to judge");
  check(lock_errors == 0 && block_errors == 0, $sformatf(
        "%0d lock and %0d block mismatches", lock_errors, block_errors));
  check(cmb_ctl.status.blocks == 32'(blocks.blocks), $sformatf(
        "status.blocks %0d, expected %0d", cmb_ctl.status.blocks, blocks.blocks));
  check(step_errors == 0, $sformatf("%0d of %0d loop steps wrong", step_errors, steps_checked));
  check(!check_steps_on || steps_checked > 0, "no loop step checked");
  $display("loop steps checked: %0d", steps_checked);
endfunction

// Blocks at the highest pair rates: lost pairs, dropped blocks, both update latencies
task automatic test_throughput();
  source.random_data = 1;
  traffic = 1;
  rate_percent = 45;
  mark_period = 100;
  delay_b = 20;
  write_dref(40);
  wait_clocks(4);
  set_enable(1);
  check_block_timing = 1;
  wait_instants(250);
  run_window(CMB_SOURCE_B, 1500);
  // Blocks of 16 pairs every 70 clocks or so, most of them dropped
  rate_percent = 24;
  run_window(CMB_SOURCE_B, 2000);
  // ks_log2 and kb_log2 change only while the combiner is disabled
  set_enable(0);
  cmb_ctl.cfg.kb_log2 <= 4'd2;
  set_enable(1);
  wait_instants(250);
  rate_percent = 20;
  run_window(CMB_SOURCE_SUM, 1500);
  run_window(CMB_SOURCE_B, 2500);
  traffic = 0;
  wait_clocks(400);
  check_blocks();
  check_windows();
  check(blocks.lost > 0 && blocks.dropped > 0 && blocks.blocks > 4, $sformatf(
        "the stimulus lost %0d pairs, dropped %0d blocks and updated %0d",
        blocks.lost,
        blocks.dropped,
        blocks.blocks
        ));
  summary("cmb throughput");
endtask

// The loops through front ends that decimate by 2 (R = 2), one input sample every
// 3 clocks: the delay step is converted with decim = 2 and the frequency step with
// F = 1/6 fe samples per clock
task automatic test_decim();
  real tau_mean;
  real theta_mean;
  real fringe_mean;
  fe_prof.cic_ratio = 12'd2;
  fe_prof.cic_shift = 6'd5;
  signal_setup();
  instant_period = 3;
  cmb_prof.decim = 13'd2;
  cmb_prof.freq_scale = {4'd2, 12'd2731};
  // The delay step doubles in input samples, so the gain is halved for the same loop
  cmb_ctl.cfg.delay_k <= gain(1, 1);
  load_model(
      make_model(
      TRUE_TAU + 0.8, 0.0, true_turn0 + true_fringe * real'(time_now) + 0.02, true_fringe + 1.0e-6
      ));
  pull_in(20000, tau_mean, theta_mean, fringe_mean);
  $display(
      "cmb decim: tau error %0.3f samples, theta error %0.3f cycles, fringe error %0.2e (means of the last 5,000 clocks)",
      tau_mean, theta_mean, fringe_mean);
  check(tau_mean < 0.1 && tau_mean > -0.1, $sformatf(
        "tau error %0.3f samples after pull-in", tau_mean));
  check(theta_mean < 0.02 && theta_mean > -0.02, $sformatf(
        "theta error %0.3f cycles after pull-in", theta_mean));
  check(cmb_ctl.status.locked === 1'b1, "not locked after pull-in");
  traffic = 0;
  wait_clocks(300);
  check_blocks();
  check_windows();
  summary("cmb decim");
endtask

// Sources, weights and fallback, on a combiner that is locked with its model right
task automatic test_source();
  signal_setup();
  load_model(make_model(TRUE_TAU, 0.0, true_turn0 + true_fringe * real'(time_now), true_fringe));
  // Unlocked: the combination falls back to A, the other sources are used as asked
  long_window(CMB_SOURCE_SUM, 300);
  long_window(CMB_SOURCE_B, 300);
  long_window(CMB_SOURCE_SUM, 3000);
  check(cmb_ctl.status.locked === 1'b1, "not locked with the model right");
  long_window(CMB_SOURCE_SUM, 600);
  long_window(CMB_SOURCE_A, 300);
  long_window(CMB_SOURCE_B, 300);

  // Weights that saturate the sum, and weights with a zero
  cmb_ctl.cfg.w_a <= 16'd65535;
  cmb_ctl.cfg.w_b <= 16'd65535;
  fe_prof.fir_taps[FIR_HALF_TAPS-1] = 18'h1FFFF;
  long_window(CMB_SOURCE_SUM, 600);
  fe_prof = unity_profile();
  cmb_ctl.cfg.w_a <= 16'd0;
  cmb_ctl.cfg.w_b <= 16'd32768;
  long_window(CMB_SOURCE_SUM, 300);
  cmb_ctl.cfg.w_a <= 16'd23170;
  cmb_ctl.cfg.w_b <= 16'd23170;

  // Unaligned: B stops, so the combination falls back
  b_on = 0;
  wait_instants(100);
  long_window(CMB_SOURCE_SUM, 300);
  long_window(CMB_SOURCE_B, 300);
  b_on = 1;
  wait_instants(250);

  // A model load at a window's close, while a block waits for its update, cancels that
  // block and clears the lock
  start_run(CMB_SOURCE_SUM);
  wait_clocks(80);
  open_window();
  wait_clocks(1000);
  while (blocks.pending.size() == 0) @(posedge clk);
  load_model(cmb_ctl.model);
  close_window(0);
  wait_clocks(300);
  check(blocks.cancelled > 0, "no block was cancelled by the model load");

  // The source value 3, which control refuses, is taken as A without fallback
  long_window(bdg_cmb_source_e'(2'd3), 300);

  // Disabled: every source gives A, B and SUM flagged
  set_enable(0);
  long_window(CMB_SOURCE_SUM, 300);
  long_window(CMB_SOURCE_B, 300);
  long_window(CMB_SOURCE_A, 300);
  set_enable(1);
  traffic = 0;
  wait_clocks(300);
  check_blocks();
  check_windows();
  check(source_count[0] > 0 && source_count[1] > 0 && source_count[2] > 0 && fallback_count >= 5,
        "a source or fallback case was not reached");
  check(saturated_sums > 0, "no combined sample saturated");
  $display("cmb source: %0d combined samples saturated", saturated_sums);
  summary("cmb source");
endtask

// ---------------------------------------------------------------------------
// Model load bursts behind a block
// ---------------------------------------------------------------------------

// Cancelled blocks by the number of loads before their block stage, for kb = 0 and kb > 0
bit burst_watch = 0;
int burst_blocks = 0;
int loads_seen[2][64];

always @(negedge clk) begin
  if (burst_watch && blocks.blocks != burst_blocks) begin
    int side;
    int loads;
    side = int'(blocks.last.kb > 0);
    loads = blocks.last.loads < 63 ? blocks.last.loads : 63;
    burst_blocks = blocks.blocks;
    if (blocks.last.cancelled) loads_seen[side][loads]++;
  end
end

function automatic int block_pairs();
  return blocks.subs * (1 << blocks.ks) + blocks.in_sub;
endfunction

// A SUM window whose second block ends just after control closes the window, then count
// model loads two clocks apart, the fastest control gives with no window open. The burst
// starts in the clock after the block's last pair (where = 0), sits in the middle of the
// time to the block stage (1), ends in the clock before the block stage takes the block
// (2), straddles that clock (3) or follows it (4). A burst too long for its place starts
// after the last pair and runs on past the block stage.
task automatic burst_round(int count, int where, bit fast);
  int size = 1 << (int'(cmb_ctl.cfg.ks_log2) + int'(cmb_ctl.cfg.kb_log2));
  int ended;
  longint span = 2 * (count - 1);
  longint last_pair;
  longint take;
  longint update_at;
  longint first;
  start_run(CMB_SOURCE_SUM);
  wait_clocks(80);
  open_window();

  // One whole block, then the block the loads follow
  ended = blocks.ended;
  @(negedge clk);
  while (blocks.ended == ended) @(negedge clk);
  // A faster tail fills the pair queue, which puts the block stage later
  if (fast) begin
    while (size - block_pairs() > 36) @(negedge clk);
    instant_period = 3;
  end
  while (size - block_pairs() > (fast ? 4 : 2)) @(negedge clk);
  ended = blocks.ended;
  close_window(0);
  instant_period = PAIR_PERIOD;
  @(negedge clk);
  repeat (60) if (blocks.ended == ended) @(negedge clk);
  if (blocks.ended == ended || blocks.pending.size() == 0 ||
      blocks.pending[$].last_pair != cycle - 1) begin
    check(0, $sformatf("no block kept at the close for the burst of %0d loads", count));
    wait_clocks(400);
    return;
  end

  // Loads from the negative edge, so each is in the clock that cycle names
  last_pair = blocks.pending[$].last_pair;
  update_at = blocks.pending[$].update_at;
  take = update_at - 163;
  case (where)
    0: first = last_pair + 1;
    1: first = last_pair + 1 + (take - last_pair - 2 - span) / 2;
    2: first = take - 1 - span;
    3: first = take - 2 * (count / 2);
    default: first = take + 1;
  endcase
  if (first <= last_pair) first = last_pair + 1;
  for (int k = 0; k < count; k++) begin
    while (cycle < first + 2 * k) @(negedge clk);
    cmb_ctl.model_load <= 1'b1;
    @(negedge clk);
    cmb_ctl.model_load <= 1'b0;
  end
  $display("clock %0d: %0d loads from last pair + %0d, block stage at + %0d, kb %0d", first, count,
           first - last_pair, take - last_pair, blocks.kb);
  while (cycle <= update_at + 20) @(negedge clk);
endtask

task automatic test_model_load_burst();
  int lengths[9] = '{1, 2, 3, 4, 5, 8, 12, 16, 32};
  int reached[7] = '{1, 2, 3, 4, 5, 8, 32};
  signal_setup();
  cmb_ctl.cfg.lock_count <= 8'd1;
  load_model(make_model(TRUE_TAU, 0.0, true_turn0 + true_fringe * real'(time_now), true_fringe));
  check_loop_link = 1;
  burst_watch = 1;
  burst_blocks = blocks.blocks;
  for (int phase = 0; phase < 2; phase++) begin
    // ks_log2 and kb_log2 change only while the combiner is disabled
    if (phase == 1) begin
      set_enable(0);
      cmb_ctl.cfg.ks_log2 <= 4'd6;
      cmb_ctl.cfg.kb_log2 <= 4'd0;
      set_enable(1);
      wait_instants(250);
    end
    foreach (lengths[s])
    for (int where = 0; where < 4; where++)
    burst_round(lengths[s], where, lengths[s] >= 16 || (s + where) % 2 == 1);
    burst_round(4, 4, 0);
    burst_round(8, 4, 1);
  end
  traffic = 0;
  wait_clocks(300);
  check_blocks();
  check_windows();
  for (int kb = 0; kb < 2; kb++) begin
    string counts = "";
    for (int n = 0; n < 64; n++)
    if (loads_seen[kb][n] > 0) counts = {counts, $sformatf(" %0d:%0d", n, loads_seen[kb][n])};
    $display("cancelled blocks with kb %s by loads before the block stage (loads:blocks):%s",
             kb > 0 ? "> 0" : "= 0", counts);
    foreach (reached[w])
    check(loads_seen[kb][reached[w]] > 0, $sformatf(
          "no block with kb %s cancelled by %0d loads before its block stage",
          kb > 0 ? "> 0" : "= 0",
          reached[w]
          ));
  end
  $display("%0d blocks cancelled by 4 or more loads, %0d loop updates checked on the link",
           blocks.burst_cancelled, loop_updates);
  check(
      blocks.burst_cancelled >= 44, $sformatf(
      "only %0d blocks cancelled by 4 or more loads before the block stage", blocks.burst_cancelled
      ));
  check(loop_updates > 0 && loop_errors == 0, $sformatf(
        "%0d loop link mismatches in %0d updates", loop_errors, loop_updates));
  summary("cmb model load burst");
endtask
