// Two-antenna combining at the top level, included in the environment class

// Combiner bits of IRQ_STATUS
localparam int CmbIrqAlign = 10;
localparam int CmbIrqDelay = 11;
localparam int CmbIrqLock = 12;
localparam int CmbIrqUnlock = 13;
localparam int CmbIrqFallback = 14;

localparam int CmbLineSamples = 16384;
localparam int CmbLatency = 16;

// 1/sqrt(2) with 1.0 = 32,768, so that two equal branches keep the AGC's noise level
localparam int CmbWeight = 23170;

// Record tolerances on tau (input samples x 2^16 at a decimation of 2) and theta (cycles x
// 2^32); 0 is exact
longint cmb_tau_tol = 0;
longint cmb_theta_tol = 0;

// Window events run this many clocks behind the schedule: the line's latency and the delay
// that software sets for D_ref
function automatic longint unsigned cmb_event_delay();
  return 64'(CmbLatency + cmb_cfg.win_delay);
endfunction

// -------------------------------------------------------------------------
// Set-up
// -------------------------------------------------------------------------

// Front-end output rate F = 1 / (decim T) samples per clock as e x 2^12 + m, with the e that
// keeps m in 2,048 to 4,095
function automatic int cmb_freq_scale(bdg_profile_cfg p);
  real rate;
  int  e;
  rate = p.input_rate / (real'(p.cic_ratio * (p.hb_enable ? 2 : 1)) * p.clock_hz);
  for (e = 15; e > 0; e--) if (int'(rate * $pow(2.0, real'(12 + e))) < 4096) break;
  return e * 4096 + int'(rate * $pow(2.0, real'(12 + e)));
endfunction

// B late by tau samples and turned by theta cycles, the model set to the same, loops frozen,
// marks every 2,048 samples, B's beats 24 clocks after A's
function void cmb_begin(real tau, real theta, int d_ref);
  cmb.gen = gen;
  cmb.b_noise_rms = air.noise_rms;
  cmb.skew = 24;
  cmb.jitter_max = 1;
  iq.jitter_max = 1;
  cmb.mark_period = 2048;
  cmb.mark_first = 256;
  cmb.chan_b.delay = tau;
  cmb.chan_b.phase = theta;
  cmb_cfg = new();
  cmb_cfg.enable = 1;
  cmb_cfg.set_d_ref(d_ref, air.clocks_per_sample);
  cmb_cfg.ks_log2 = 6;
  cmb_cfg.kb_log2 = 2;
  cmb_cfg.lock_mag = 2500;
  cmb_cfg.lock_phase = 3277;
  cmb_cfg.lock_count = 3;
  cmb_cfg.unlock_count = 4;
  cmb_cfg.w_a = CmbWeight;
  cmb_cfg.w_b = CmbWeight;
  cmb_cfg.set_model(tau, 0.0, theta, 0.0, 0);
  cmb.start(1000.0);
endfunction

// Loop gains per block: phase 0.25 and 0.02, delay 0.1, and the frequency detector off. With
// 64-pair sub-blocks at 50 Msym/s a frequency gain of 0.25 drove freq_corr to its ends on
// noise, and 1/64 still moved theta 0.05 cycles at 5 Msym/s.
function void cmb_loops_on();
  cmb_cfg.phase_kp = bdg_profile_cfg::gain_word(0.25);
  cmb_cfg.phase_ki = bdg_profile_cfg::gain_word(0.02);
  cmb_cfg.freq_k   = 32'h0;
  cmb_cfg.delay_k  = bdg_profile_cfg::gain_word(0.1);
endfunction

task automatic cmb_program();
  cmb_regs.write_settings(cmb_cfg);
  cmb_regs.load_model(cmb_cfg);
endtask

task automatic cmb_wait_aligned(longint unsigned by);
  bit [31:0] data;
  do begin
    bus.wait_clocks(400);
    bus.read(bdg_cmb_map::Status, data);
  end while (!data[bdg_cmb_map::StatusAligned] && iq_vif.time_now < by);
  sb.check(data[bdg_cmb_map::StatusAligned], $sformatf(
           "B not aligned at time %0d, CMB_STATUS %08h", iq_vif.time_now, data));
endtask

// -------------------------------------------------------------------------
// Expectations
// -------------------------------------------------------------------------

// Record tau: the model's tau at t, clamped to what the line serves at D_ref
function automatic longint cmb_tau_at(longint unsigned t);
  longint tau;
  longint low;
  longint high;
  int d;
  d = (cmb_cfg.d_ref < CmbLineSamples - 128) ? cmb_cfg.d_ref : CmbLineSamples - 128;
  tau = longint'($signed(32'(cmb_cfg.tau_at(t))));
  low = longint'(d - (CmbLineSamples - 128)) * 65536;
  high = longint'(d - 2) * 65536 + 65535;
  if (tau < low) return low;
  if (tau > high) return high;
  return tau;
endfunction

function automatic bit cmb_clamped(longint unsigned t);
  return cmb_tau_at(t) != longint'($signed(32'(cmb_cfg.tau_at(t))));
endfunction

// Combiner words by the source table, from enable, the profile source and the lock and
// alignment state that the scenario gives at open
function void cmb_expect(bdg_expect e, bit enabled, int source, bit locked, bit aligned);
  longint unsigned close;
  e.cmb_words = enabled;
  if (!enabled) return;
  e.cmb_locked   = locked;
  e.cmb_aligned  = aligned;
  e.cmb_fallback = 0;
  e.cmb_source   = CMB_SOURCE_A;
  if (source == CMB_SOURCE_B) e.cmb_source = CMB_SOURCE_B;
  if (source == CMB_SOURCE_SUM) begin
    e.cmb_fallback = !(locked && aligned);
    e.cmb_source   = e.cmb_fallback ? CMB_SOURCE_A : CMB_SOURCE_SUM;
  end
  close = e.win_time + e.burst.win_length + cmb_event_delay();
  e.cmb_tau = cmb_tau_at(close);

  // The delay loop measures in front-end samples, so its tolerance follows the decimation
  e.cmb_tau_tol = cmb_tau_tol * e.prof.cic_ratio * (e.prof.hb_enable ? 2 : 1) / 2;
  e.cmb_theta = cmb_cfg.theta_at(close);
  e.cmb_theta_tol = cmb_theta_tol;
  e.cmb_delay_err = cmb_clamped(close);
endfunction

// Chain model on what the window's source puts in the capture ring. B adds nothing outside
// view samples b_first to b_last.
function void cmb_predict(bdg_expect e, longint b_first = 0,
                          longint b_last = 64'h7FFF_FFFF_FFFF_FFFF);
  bdg_iq_driver saved;
  int used;
  real gain_db;
  used = e.cmb_words ? e.cmb_source : CMB_SOURCE_A;
  case (used)
    CMB_SOURCE_B: cmb_view.set(0.0, 1.0, cmb_cfg.d_ref, cmb_cfg.win_delay);
    CMB_SOURCE_SUM:
    cmb_view.set(real'(cmb_cfg.w_a) / 32768.0, real'(cmb_cfg.w_b) / 32768.0, cmb_cfg.d_ref,
                 cmb_cfg.win_delay);
    default: cmb_view.set(1.0, 0.0, cmb_cfg.d_ref, cmb_cfg.win_delay);
  endcase
  cmb_view.b_first = b_first;
  cmb_view.b_last = b_last;

  // The PM model holds its SNR to the burst's Es_f/N0, which the sum raises by its gain
  gain_db = 0.0;
  if (used == CMB_SOURCE_SUM && cmb.chan_b.signal_on)
    gain_db = 20.0 * $log10(
        (cmb_view.w_a + cmb_view.w_b * cmb.chan_b.gain) / $sqrt(
            cmb_view.w_a * cmb_view.w_a + cmb_view.w_b * cmb_view.w_b
        )
    );
  if (used == CMB_SOURCE_B && cmb.chan_b.signal_on) gain_db = 20.0 * $log10(cmb.chan_b.gain);
  e.burst.esn0_db += gain_db;
  saved = iq;
  iq = cmb_view;
  if (e.carrier_pm) pm_predict(e);
  else predict(e);
  iq = saved;
  e.burst.esn0_db -= gain_db;
endfunction

// View sample of the first A beat taken at or after time t
function automatic longint cmb_view_sample_at(longint unsigned t);
  return iq.first_sample_at(real'(t)) - longint'(cmb_cfg.d_ref);
endfunction

// A PSK burst placed at window start s on a profile
function bdg_expect cmb_place(bdg_burst b, longint unsigned s, int profile);
  bdg_expect e;
  plan(b, s, window_clocks(b), profile, e);
  return e;
endfunction

// The planned burst on both antennas, and its window's record and model
function void cmb_model(bdg_expect e, bit enabled, int source, bit locked, bit aligned,
                        longint b_first = 0, longint b_last = 64'h7FFF_FFFF_FFFF_FFFF);
  cmb.add_burst(e.burst);
  cmb_expect(e, enabled, source, locked, aligned);
  cmb_predict(e, b_first, b_last);
  check_model(e);
  $display("%s on profile %0d", e.burst.sprint(), e.profile);
endfunction

function bdg_expect cmb_psk_at(bdg_burst b, longint unsigned s, int profile, bit enabled,
                               int source, bit locked, bit aligned);
  bdg_expect e;
  e = cmb_place(b, s, profile);
  cmb_model(e, enabled, source, locked, aligned);
  return e;
endfunction

function bdg_expect cmb_pm_at(bdg_pm_burst b, longint unsigned s, bit enabled, int source,
                              bit locked, bit aligned);
  bdg_expect e;
  pm_plan(b, s, pm_window_clocks(b), e);
  cmb.add_burst(b);
  cmb_expect(e, enabled, source, locked, aligned);
  cmb_predict(e);
  $display("%s", b.sprint_pm());
  return e;
endfunction

function bdg_burst cmb_new_burst(int doppler_hz = 0);
  bdg_burst b;
  b = new_burst(600, 1, 10);
  if (doppler_hz != 0) begin
    b.doppler_hz = doppler_hz;
    b.doppler_rate_hz_s = 0;
  end
  return b;
endfunction

// Entries again with the profile each burst was planned on
task automatic cmb_entries(bdg_burst b[$], bdg_expect e[$]);
  foreach (b[i])
    regs.write_entry(b[i].entry, b[i].win_start, b[i].win_length, b[i].predicted_freq,
                     b[i].predicted_rate, air.clocks_per_sample, e[i].profile);
endtask

// Profile 0 and the PSK code, then the combiner with every profile's source
task automatic cmb_program_psk(bdg_burst b[$], bdg_expect e[$], int sources[int]);
  directed_program(b);
  foreach (sources[p]) begin
    if (p != 0) regs.write_profile(p, prof);
    cmb_regs.write_source(p, sources[p], cmb_freq_scale(prof));
  end
  cmb_entries(b, e);
  cmb_program();
endtask

task automatic cmb_go(bdg_expect e[$], longint unsigned first_start);
  foreach (e[i]) sb.add(e[i]);
  cmb_wait_aligned(first_start - 2000);
  sb.check(iq_vif.time_now + 1000 < first_start, $sformatf(
           "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, first_start));
  commit_schedule();
  enable();
endtask

task automatic cmb_end(longint unsigned s);
  wait_records(sb.status_seen + sb.outstanding(), s - iq_vif.time_now + 400_000);
  sb.check(cmb.b_refused == 0, $sformatf("%0d B samples refused outside reset", cmb.b_refused));
endtask

// -------------------------------------------------------------------------
// Tests
// -------------------------------------------------------------------------

task automatic test_cmb();
  string name;
  if (!$value$plusargs("cmb_case=%s", name)) name = "end_to_end";
  sb.check(cmb != null, "the testbench has no port B");
  if (cmb == null) return;
  case (name)
    "end_to_end": test_cmb_end_to_end();
    "enable_mid_window": test_cmb_enable_mid_window();
    "resets": test_cmb_resets();
    "align_error": test_cmb_align_error();
    "doppler_apart": test_cmb_doppler_apart();
    "two_rates": test_cmb_two_rates();
    "noise_b": test_cmb_noise_b();
    "throughput": test_cmb_throughput();
    "delay_clamp": test_cmb_delay_clamp();
    default: $fatal(1, "unknown combiner case %s", name);
  endcase
endtask

// Bursts from A, B and the combination on touching windows: PSK at 25 Msym/s on profiles 0
// (combination) and 2 (A), PSK at 12.5 Msym/s (R = 2) on profile 3 (B), and PM at N = 2
// (6.25 Msym/s) on profile 1 (combination). The loops are frozen and the model is exact, so
// every combiner word is exact.
task automatic test_cmb_end_to_end();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_pm_burst pb;
  longint unsigned s;
  longint unsigned first_start;
  int sources[int];
  bit [31:0] data;
  int plan_profile[6] = '{0, 2, 3, 0, 1, 0};
  bdg_profile_cfg reference;
  bdg_profile_cfg half_rate;

  pm_setup();
  void'(pm_profile(1, 2, 1.0));
  reference = prof;
  half_rate = new();
  half_rate.symbol_rate = 12.5e6;
  half_rate.input_rate = prof.input_rate;
  half_rate.cic_ratio = 2;
  half_rate.cic_shift = 4;
  half_rate.cic_gain = 32768;
  half_rate.input_noise_rms = prof.input_noise_rms;
  half_rate.agc_target = int'(1.6 * half_rate.output_noise_rms());
  half_rate.design_fir();
  sources = '{0: CMB_SOURCE_SUM, 1: CMB_SOURCE_SUM, 2: CMB_SOURCE_A, 3: CMB_SOURCE_B};

  cmb_begin(37.25, 0.3, 128);
  first_start = 60_000;
  s = first_start;
  foreach (plan_profile[i]) begin
    if (plan_profile[i] == 1) begin
      pb = pm_new_burst(1, pm_es_for(6.0, 1000), 1000, 1);
      b.push_back(pb);
      e.push_back(cmb_pm_at(pb, s, 1, CMB_SOURCE_SUM, 1, 1));
    end else begin
      prof = (plan_profile[i] == 3) ? half_rate : reference;
      air.samples_per_symbol = prof.input_samples_per_symbol();
      b.push_back(cmb_new_burst());
      e.push_back(cmb_psk_at(b[$], s, plan_profile[i], 1, sources[plan_profile[i]], i > 0, 1));
      prof = reference;
      air.samples_per_symbol = prof.input_samples_per_symbol();
    end
    if (i < $size(plan_profile) - 1) e[$].win_cut_any = 1;
    s += b[$].win_length;
  end
  if ($test$plusargs("model_only")) return;

  pm_program(b);
  regs.write_profile(2, prof);
  regs.write_profile(3, half_rate);
  foreach (sources[p])
    cmb_regs.write_source(p, sources[p], cmb_freq_scale((p == 3) ? half_rate : prof));
  foreach (b[i])
    if (plan_profile[i] != 1)
      regs.write_entry(b[i].entry, b[i].win_start, b[i].win_length, b[i].predicted_freq,
                       b[i].predicted_rate, air.clocks_per_sample, plan_profile[i]);
  cmb_program();
  bus.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  cmb_go(e, first_start);
  cmb_end(s);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(
      data[CmbIrqFallback] && data[CmbIrqLock] && !data[CmbIrqUnlock] &&
               !data[CmbIrqAlign] && !data[CmbIrqDelay],
      $sformatf("IRQ_STATUS %08h, expected fallback and lock only of the combiner's bits", data));
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(e.size()), "CNT_STATUS");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(sb.frames_seen), "CNT_FRAMES");
  expect_reg(REG_CNT_OVERRUN, 32'hFFFF_FFFF, 32'd0, "CNT_OVERRUN");

  // Live status with the loops frozen: the models alone, still aligned and locked
  expect_reg(bdg_cmb_map::Status, 32'h0000_0103, 32'h0000_0003, "CMB_STATUS");
  expect_reg(bdg_cmb_map::Tau, 32'hFFFF_FFFF, 32'(cmb_cfg.tau0), "CMB_TAU");
  expect_reg(bdg_cmb_map::Theta, 32'hFFFF_FFFF, 32'(cmb_cfg.theta0), "CMB_THETA");
  expect_reg(bdg_cmb_map::FreqCorr, 32'hFFFF_FFFF, 32'h0, "CMB_FREQ_CORR");
  bus.read(bdg_cmb_map::R0I, data);
  bus.read(bdg_cmb_map::Blocks, data);
  sb.check(data > 0, "CMB_BLOCKS reads 0 after six windows");
endtask

// Enable while a combination window is open on a disabled combiner, and disable while a
// combined window is open. Sources are held from the open, A's samples run on untouched, and
// each record is exact.
task automatic test_cmb_enable_mid_window();
  bdg_burst b[$];
  bdg_expect e[$];
  longint unsigned s;
  longint unsigned first_start;
  longint unsigned on_at;
  longint unsigned off_at;
  int sources[int];

  directed_setup();
  cmb_begin(37.25, 0.3, 128);
  cmb_cfg.enable = 0;
  first_start = 60_000;
  s = first_start;

  // Window 0 opens disabled; the enable comes 100 symbols into its payload, so B aligns at
  // the next mark and locks on the rest of the burst
  b.push_back(cmb_new_burst());
  e.push_back(cmb_psk_at(b[0], s, 0, 0, CMB_SOURCE_SUM, 0, 0));
  on_at = longint'(b[0].arrival_time + real'(prof.preamble_len + HEADER_SYMBOLS + 100) *
                   air.clocks_per_symbol()) + cmb_event_delay();
  s += b[0].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));

  // Window 1 opens locked and combined; the disable comes 300 symbols into its payload, and B
  // adds nothing from there
  b.push_back(cmb_new_burst());
  e.push_back(cmb_place(b[1], s, 0));
  off_at = longint'(b[1].arrival_time + real'(prof.preamble_len + HEADER_SYMBOLS + 300) *
                    air.clocks_per_symbol()) + cmb_event_delay();
  cmb_model(e[1], 1, CMB_SOURCE_SUM, 1, 1, 0, cmb_view_sample_at(off_at) - 1);
  s += b[1].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));

  // Window 2 opens disabled
  b.push_back(cmb_new_burst());
  e.push_back(cmb_psk_at(b[2], s, 0, 0, CMB_SOURCE_SUM, 0, 0));
  s += b[2].win_length;
  if ($test$plusargs("model_only")) return;

  sources = '{0: CMB_SOURCE_SUM};
  cmb_program_psk(b, e, sources);
  foreach (e[i]) sb.add(e[i]);
  sb.check(iq_vif.time_now + 1000 < first_start, "set-up ran past the first window");
  commit_schedule();
  enable();
  poll_until(on_at);
  cmb_regs.write_ctrl(1);
  $display("combiner enabled at %0d, window 0 open from %0d to %0d", iq_vif.time_now,
           b[0].win_start + cmb_event_delay(),
           b[0].win_start + b[0].win_length + cmb_event_delay());
  poll_until(off_at);
  cmb_regs.write_ctrl(0);
  $display("combiner disabled at %0d, window 1 open from %0d to %0d", iq_vif.time_now,
           b[1].win_start + cmb_event_delay(),
           b[1].win_start + b[1].win_length + cmb_event_delay());
  sb.check(iq_vif.time_now < b[1].win_start + b[1].win_length, "disable after window 1's end");
  cmb_end(s);
  expect_reg(REG_CNT_OVERRUN, 32'hFFFF_FFFF, 32'd0, "CNT_OVERRUN");
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'd3, "CNT_STATUS");
endtask

// Receive reset inside a combined window, then a full reset, each with a register access in
// the first clock after it; combination windows fall back to A until the combiner relocks
task automatic test_cmb_resets();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect lost[$];
  longint unsigned s;
  longint unsigned first_start;
  longint unsigned reset_at;
  longint unsigned edge_e;
  raw_result_t r;
  int sources[int];
  int refused;
  int b_refused;
  bit [15:0] zero_regs[9] = '{
      bdg_cmb_map::WinDelay,
      bdg_cmb_map::Block,
      bdg_cmb_map::Weights,
      bdg_cmb_map::Tau0,
      bdg_cmb_map::Theta0,
      bdg_cmb_map::Status,
      bdg_cmb_map::Tau,
      bdg_cmb_map::Theta,
      bdg_cmb_map::Blocks
  };

  directed_setup();
  cmb_begin(37.25, 0.3, 128);
  first_start = 60_000;
  s = first_start;

  // Windows 0 and 1 as in normal operation; the receive reset comes in window 1's payload
  for (int i = 0; i < 2; i++) begin
    b.push_back(cmb_new_burst());
    e.push_back(cmb_psk_at(b[i], s, 0, 1, CMB_SOURCE_SUM, i > 0, 1));
    s += b[i].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  reset_at = burst_end(b[1], 20_000);

  // Window 2 opens after two mark periods, aligned but not locked; window 3 is combined
  s = reset_at + 20_000;
  burst_count = 0;
  for (int i = 2; i < 4; i++) begin
    b.push_back(cmb_new_burst());
    e.push_back(cmb_psk_at(b[i], s, 0, 1, CMB_SOURCE_SUM, i > 2, 1));
    s += b[i].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  if ($test$plusargs("model_only")) return;

  sources = '{0: CMB_SOURCE_SUM};
  cmb_program_psk(b, e, sources);
  sb.add(e[0]);
  sb.add(e[1]);
  cmb_wait_aligned(first_start - 2000);
  commit_schedule();
  enable();
  poll_until(reset_at);

  // Receive reset, and a combiner write and status read in its first clock out
  refused   = iq.samples_refused;
  b_refused = cmb.b_refused;
  bus.lock.get(1);
  raw_access(1, REG_CTRL, 32'h0000_0103, 0, 16'h0, r);
  edge_e = r.b_clock;
  while (iq_vif.time_now < edge_e + RX_RESET_CYCLES) @(posedge iq_vif.clk);
  raw_access(1, bdg_cmb_map::Weights, {16'(cmb_cfg.w_b), 16'(cmb_cfg.w_a)}, 1, bdg_cmb_map::Status,
             r);
  bus.lock.put(1);
  sb.check(
      r.aw_clock == longint'(edge_e) + RX_RESET_CYCLES + 1 && r.w_clock == r.aw_clock &&
          r.ar_clock == r.aw_clock,
      $sformatf(
      "first clock after the receive reset (e + %0d): AW taken at e + %0d, W at e + %0d, AR at e + %0d",
      RX_RESET_CYCLES + 1,
      r.aw_clock - longint'(edge_e),
      r.w_clock - longint'(edge_e),
      r.ar_clock - longint'(edge_e)
      ));
  sb.check(
      r.bresp == AXI_RESP_OKAY && r.rresp == AXI_RESP_OKAY &&
          r.rdata[bdg_cmb_map::StatusAligned] == 0 && r.rdata[bdg_cmb_map::StatusLocked] == 0,
      $sformatf(
      "first clock after the receive reset: BRESP %0d RRESP %0d CMB_STATUS %08h, expected unaligned and unlocked",
      r.bresp,
      r.rresp,
      r.rdata
      ));
  lost.push_back(sb.expected.pop_back());
  sb.receive_reset(lost);
  sb.add(e[2]);
  sb.add(e[3]);
  sb.check(
      iq.samples_refused - refused <= RX_RESET_CYCLES &&
               cmb.b_refused - b_refused <= RX_RESET_CYCLES,
      $sformatf(
      "%0d A and %0d B samples refused around the receive reset",
      iq.samples_refused - refused,
      cmb.b_refused - b_refused
      ));
  iq.samples_refused = refused;
  cmb.b_refused = b_refused;
  cmb_end(s);
  expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'd1, "CNT_DROPPED");
  expect_reg(bdg_cmb_map::Weights, 32'hFFFF_FFFF, {16'(cmb_cfg.w_b), 16'(cmb_cfg.w_a)},
             "CMB_WEIGHTS written in the first clock after the receive reset");

  // Full reset, and a combiner write and read in its first clock
  iq_vif.rst_n <= 1'b0;
  bus.idle();
  memory.in_reset = 1;
  iq.running = 0;
  cmb.running = 0;
  repeat (8) @(posedge iq_vif.clk);
  iq_vif.rst_n <= 1'b1;
  memory.in_reset = 0;
  bus.lock.get(1);
  raw_access(1, bdg_cmb_map::Dref, 32'd96, 1, bdg_cmb_map::Ctrl, r);
  bus.lock.put(1);
  sb.check(r.aw_clock == 0 && r.w_clock == 0 && r.ar_clock == 0, $sformatf(
           "first clock after rst_n: AW taken in clock %0d, W in %0d, AR in %0d, expected 0",
           r.aw_clock,
           r.w_clock,
           r.ar_clock
           ));
  sb.check(r.bresp == AXI_RESP_OKAY && r.rresp == AXI_RESP_OKAY && r.rdata == 0, $sformatf(
           "first clock after rst_n: BRESP %0d RRESP %0d CMB_CTRL %08h, expected 0",
           r.bresp,
           r.rresp,
           r.rdata
           ));
  expect_reg(bdg_cmb_map::Dref, 32'hFFFF_FFFF, 32'd96, "CMB_DREF written in the first clock");
  foreach (zero_regs[k])
    expect_reg(zero_regs[k], 32'hFFFF_FFFF, 32'h0, $sformatf(
               "combiner register %04h after rst_n", zero_regs[k]));

  // Everything again from the start: window 0 falls back, window 1 is combined
  sb.power_reset();
  host.reset();
  burst_count = 0;
  slot_count  = 0;
  cmb.restart(1000.0);
  b.delete();
  e.delete();
  s = first_start;
  for (int i = 0; i < 2; i++) begin
    b.push_back(cmb_new_burst());
    e.push_back(cmb_psk_at(b[i], s, 0, 1, CMB_SOURCE_SUM, i > 0, 1));
    s += b[i].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  cmb_program_psk(b, e, sources);
  cmb_go(e, first_start);
  cmb_end(s);
endtask

// Alignment errors in combined windows: a B mark five samples off in window 1, and a B gap
// of 400 clocks (about 94 beats behind A) in window 2. Each window's record flags it, the
// sticky bit is set each time, and the next mark pair realigns B for window 3.
task automatic test_cmb_align_error();
  bdg_burst b[$];
  bdg_expect e[$];
  longint unsigned s;
  longint unsigned first_start;
  longint bad_mark;
  longint gap_at;
  longint error_view;
  int sources[int];
  bit [31:0] data;

  directed_setup();
  cmb_begin(37.25, 0.3, 128);
  first_start = 60_000;
  s = first_start;
  for (int i = 0; i < 4; i++) begin
    b.push_back(cmb_new_burst());
    e.push_back(cmb_place(b[i], s, 0));
    s += b[i].win_length + 64'(int'(128.0 * air.clocks_per_symbol()));
  end

  // The first mark on the grid 400 symbols into window 1's payload, five samples late on B
  bad_mark = iq.first_sample_at(b[1].arrival_time + real'(prof.preamble_len + HEADER_SYMBOLS +
                                                          400) * air.clocks_per_symbol());
  bad_mark = cmb.mark_first + ((bad_mark - cmb.mark_first) / cmb.mark_period + 1) * cmb.mark_period;
  cmb.b_mark_move_at.push_back(bad_mark);
  cmb.b_mark_move_by.push_back(5);

  // The gap 400 symbols into window 2's payload
  gap_at = iq.first_sample_at(b[2].arrival_time + real'(prof.preamble_len + HEADER_SYMBOLS + 400) *
                              air.clocks_per_symbol());
  cmb.add_b_gap(gap_at, 400);
  $display("bad B mark at sample %0d, B gap at sample %0d", bad_mark, gap_at);

  // B is left out of the model from each error on, which the front ends see as up to a mark
  // period of A alone
  for (int i = 0; i < 4; i++) begin
    error_view = 64'h7FFF_FFFF_FFFF_FFFF;
    if (i == 1) error_view = bad_mark - cmb_cfg.d_ref;
    if (i == 2) error_view = gap_at - cmb_cfg.d_ref;
    cmb_model(e[i], 1, CMB_SOURCE_SUM, i > 0, 1, 0, error_view);
    e[i].cmb_align_err = (i == 1 || i == 2);
  end
  if ($test$plusargs("model_only")) return;

  sources = '{0: CMB_SOURCE_SUM};
  cmb_program_psk(b, e, sources);
  bus.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  cmb_go(e, first_start);
  wait_records(2, b[1].win_start + b[1].win_length + 200_000 - iq_vif.time_now);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(data[CmbIrqAlign], $sformatf(
           "IRQ_STATUS %08h after the bad mark, alignment error bit %0d clear", data, CmbIrqAlign));
  bus.write(REG_IRQ_STATUS, 32'(1) << CmbIrqAlign);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[CmbIrqAlign], "alignment error bit not cleared by its write of 1");
  wait_records(3, b[2].win_start + b[2].win_length + 200_000 - iq_vif.time_now);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(data[CmbIrqAlign], $sformatf(
           "IRQ_STATUS %08h after the B gap, alignment error bit %0d clear", data, CmbIrqAlign));
  cmb_end(s);
  bus.read(bdg_cmb_map::Status, data);
  sb.check(data[bdg_cmb_map::StatusAligned] && data[bdg_cmb_map::StatusLocked], $sformatf(
           "CMB_STATUS %08h at the end, expected aligned and locked", data));
endtask

// Combined bursts back to back on entries 500 kHz apart in Doppler, with B 21 us late
// (2,100.5 samples at 100 Msps) and the loops running. A design that delayed B after the
// front ends would see the combining phase move by half a cycle between entries.
task automatic test_cmb_doppler_apart();
  bdg_burst b[$];
  bdg_expect e[$];
  longint unsigned s;
  longint unsigned first_start;
  int sources[int];
  bit [31:0] data;

  directed_setup();
  cmb_begin(2100.5, 0.7, 2232);
  cmb_loops_on();
  cmb_tau_tol = 16384;
  cmb_theta_tol = 64'(int'(0.03 * 4294967296.0));
  first_start = 60_000;
  s = first_start;
  for (int i = 0; i < 4; i++) begin
    b.push_back(cmb_new_burst((i % 2 == 0) ? 250_000 : -250_000));
    e.push_back(cmb_psk_at(b[i], s, 0, 1, CMB_SOURCE_SUM, i > 0, 1));
    s += b[i].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  if ($test$plusargs("model_only")) return;
  sources = '{0: CMB_SOURCE_SUM};
  cmb_program_psk(b, e, sources);
  bus.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  cmb_go(e, first_start);
  cmb_end(s);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[CmbIrqUnlock], $sformatf("IRQ_STATUS %08h: the combiner unlocked", data));
endtask

// Combined bursts at 50 Msym/s (R = 1) and 200 / (4 R) Msym/s interleaved from one 200 Msps
// port, both profiles with the halfband and the loops running. R comes from +slow_ratio, 50
// (1 Msym/s) unless given.
task automatic test_cmb_two_rates();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_profile_cfg rates[2];
  longint unsigned s;
  longint unsigned first_start;
  bit [31:0] data;
  int pick[3] = '{0, 1, 0};
  int ratio;

  if (!$value$plusargs("slow_ratio=%d", ratio)) ratio = 50;
  reference_profile();
  prof.symbol_rate = 50.0e6;
  prof.input_rate  = 200.0e6;
  prof.agc_target  = int'(1.6 * prof.output_noise_rms());
  prof.design_fir();
  rates[0] = prof;

  // Output level as the 50 Msym/s profile's
  rates[1] = new();
  rates[1].symbol_rate = 200.0e6 / real'(4 * ratio);
  rates[1].input_rate = 200.0e6;
  rates[1].cic_ratio = ratio;
  cic_normalize(rates[1]);
  rates[1].hb_enable = 1;
  rates[1].input_noise_rms = prof.input_noise_rms;
  rates[1].agc_target = int'(1.6 * rates[1].output_noise_rms());
  rates[1].design_fir();
  air.clocks_per_sample = prof.clock_hz / prof.input_rate;
  codes.push_back(shipped_code(0, 1, 1));
  gen.add_code(codes[0], 5);
  iq.start(1000.0);

  cmb_begin(100.75, 0.45, 256);
  cmb_loops_on();
  cmb_tau_tol = 16384;
  cmb_theta_tol = 64'(int'(0.03 * 4294967296.0));
  first_start = 60_000;
  s = first_start;
  foreach (pick[i]) begin
    prof = rates[pick[i]];
    air.samples_per_symbol = prof.input_samples_per_symbol();
    b.push_back(cmb_new_burst());
    e.push_back(cmb_psk_at(b[i], s, pick[i], 1, CMB_SOURCE_SUM, i > 0, 1));
    s += b[i].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  if ($test$plusargs("model_only")) return;

  prof = rates[0];
  air.samples_per_symbol = prof.input_samples_per_symbol();
  directed_program(b);
  regs.write_profile(1, rates[1]);
  cmb_regs.write_source(0, CMB_SOURCE_SUM, cmb_freq_scale(rates[0]));
  cmb_regs.write_source(1, CMB_SOURCE_SUM, cmb_freq_scale(rates[1]));
  cmb_entries(b, e);
  cmb_program();
  bus.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  cmb_go(e, first_start);
  cmb_end(s);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[CmbIrqUnlock], $sformatf("IRQ_STATUS %08h: the combiner unlocked", data));
endtask

// B carries noise alone for two windows: the combiner must not lock, and both windows fall
// back to A and say so. B's signal then returns and the combiner relocks with no new model
// load. The model's epoch lies 2^30 clocks back, with a delay rate and a fringe, so after a
// receive reset the combiner relocks from the model alone.
task automatic test_cmb_noise_b();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect lost[$];
  longint unsigned s;
  longint unsigned first_start;
  longint unsigned reset_at;
  real epoch;
  real rate;
  real fringe;
  int sources[int];
  int refused;
  int b_refused;
  bit [31:0] data;

  directed_setup();
  epoch  = -1073741824.0;
  rate   = 1.0e-7;
  fringe = 2.0e-7;
  cmb_begin(0.0, 0.0, 256);
  cmb_loops_on();
  cmb_tau_tol = 16384;
  cmb_theta_tol = 64'(int'(0.05 * 4294967296.0));

  // Channel and model agree: B's delay passes 90 samples about now
  cmb.chan_b.epoch = epoch;
  cmb.chan_b.delay = 90.0 - rate * (40_000.0 - epoch);
  cmb.chan_b.delay_rate = rate;
  cmb.chan_b.phase = 0.2;
  cmb.chan_b.fringe = fringe;
  cmb_cfg.set_model(cmb.chan_b.delay, rate, 0.2, fringe, 64'(longint'(epoch)));
  first_start = 60_000;
  s = first_start;

  // Windows 0 and 1 with noise alone on B, 2 with B's signal back, 3 and 4 locked; the
  // receive reset between 4 and 5, after which burst ids restart
  for (int i = 0; i < 7; i++) begin
    if (i == 5) begin
      reset_at = s + 20_000;
      s += 60_000;
      burst_count = 0;
    end
    b.push_back(cmb_new_burst());
    cmb.chan_b.signal_on = (i >= 2);
    e.push_back(cmb_psk_at(b[i], s, 0, 1, CMB_SOURCE_SUM, i == 3 || i == 4 || i == 6, 1));
    s += b[i].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  cmb.chan_b.signal_on = 1;
  if ($test$plusargs("model_only")) return;

  sources = '{0: CMB_SOURCE_SUM};
  cmb_program_psk(b, e, sources);
  bus.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  foreach (e[i]) if (i < 5) sb.add(e[i]);
  cmb_wait_aligned(first_start - 2000);
  commit_schedule();
  enable();
  wait_records(2, b[1].win_start + b[1].win_length + 200_000 - iq_vif.time_now);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[CmbIrqLock] && data[CmbIrqFallback], $sformatf(
           "IRQ_STATUS %08h after the noise-only windows, expected fallback and no lock", data));
  wait_records(5, reset_at - iq_vif.time_now);
  sb.check(iq_vif.time_now < reset_at, "window 4's record came after the planned reset time");
  wait_until(reset_at);
  refused   = iq.samples_refused;
  b_refused = cmb.b_refused;
  bus.write(REG_CTRL, 32'h0000_0103);
  lost.delete();
  sb.receive_reset(lost);
  sb.add(e[5]);
  sb.add(e[6]);
  bus.wait_clocks(100);
  sb.check(
      iq.samples_refused - refused <= RX_RESET_CYCLES &&
               cmb.b_refused - b_refused <= RX_RESET_CYCLES,
      $sformatf(
      "%0d A and %0d B samples refused around the receive reset",
      iq.samples_refused - refused,
      cmb.b_refused - b_refused
      ));
  iq.samples_refused = refused;
  cmb.b_refused = b_refused;
  cmb_end(s);
endtask

// The release's throughput case with both ports at 200 Msps and the combination on every
// window: eight back-to-back bursts of two r45_k16384 codewords at 50 Msym/s with two input
// gaps each, on both ports alike, and nothing dropped
task automatic test_cmb_throughput();
  bdg_burst b[$];
  bdg_expect e[$];
  longint unsigned s;
  longint unsigned first_start;
  real last_symbol;
  longint at;
  int bursts;
  int sources[int];
  int cap;
  int gap;

  throughput_profile();
  if (!$value$plusargs("bursts=%d", bursts)) bursts = 8;
  cap = 25;
  codes.push_back(shipped_code(8, 1, 2));
  gen.add_code(codes[0], 5);
  iq.start(1000.0);
  memory.aw_ready_pct = 90;
  memory.w_ready_pct = 90;
  memory.b_latency_max = 8;
  frame_size = 65536;
  cmb_begin(300.5, 0.6, 512);
  cmb_loops_on();
  cmb_tau_tol = 16384;
  cmb_theta_tol = 64'(int'(0.03 * 4294967296.0));
  first_start = 60_000;
  s = first_start;
  for (int i = 0; i < bursts; i++) begin
    b.push_back(throughput_burst(700));
    e.push_back(cmb_place(b[i], s, 0));

    // Two short valid gaps in the payload on both ports, caught up at one sample per clock
    for (int g = 0; g < 2; g++) begin
      at = iq.first_sample_at(b[i].arrival_time + real'(prof.preamble_len + HEADER_SYMBOLS +
                                                        2000 + 9000 * g) * air.clocks_per_symbol());
      gap = rng.range(16, 128);
      iq.add_gap(at, gap);
      cmb.add_b_gap(at, gap);
    end
    cmb_model(e[i], 1, CMB_SOURCE_SUM, i > 0, 1);
    e[i].iter_cap = cap;
    last_symbol = b[i].arrival_time + real'(b[i].total_symbols()) * b[i].symbol_period;
    s = 64'(longint'($ceil(last_symbol + 256.0 * air.clocks_per_symbol())));
  end
  if ($test$plusargs("model_only")) return;

  sources = '{0: CMB_SOURCE_SUM};
  cmb_program_psk(b, e, sources);
  bus.write(REG_DEC_CTRL, {20'h0, 4'd12, 2'b00, 6'(cap)});
  cmb_go(e, first_start);
  cmb_end(s);
  expect_reg(REG_CNT_OVERRUN, 32'hFFFF_FFFF, 32'd0, "CNT_OVERRUN");
  expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'd0, "CNT_DROPPED");
  expect_reg(REG_CNT_MISSED, 32'hFFFF_FFFF, 32'd0, "CNT_MISSED");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(2 * bursts), "CNT_FRAMES");
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(bursts), "CNT_STATUS");
endtask

// tau beyond each end of the line: the record gives the clamped tau and the delay error, the
// combination falls back to A because B is read at the wrong place, and the sticky bit is
// set. A model back inside the line clears it for the last window.
task automatic test_cmb_delay_clamp();
  bdg_burst b[$];
  bdg_expect e[$];
  longint unsigned s;
  longint unsigned first_start;
  longint unsigned load_at[2];
  bdg_cmb_settings models[3];
  int sources[int];
  bit [31:0] data;
  real tau_of[3] = '{140.0, -16300.0, 37.25};

  directed_setup();
  cmb_begin(37.25, 0.3, 128);
  foreach (models[i]) begin
    models[i] = new();
    models[i].enable = 1;
    models[i].set_model(tau_of[i], 0.0, 0.3, 0.0, 0);
  end
  first_start = 60_000;
  s = first_start;
  for (int i = 0; i < 3; i++) begin
    cmb_cfg.set_model(tau_of[i], 0.0, 0.3, 0.0, 0);
    b.push_back(cmb_new_burst());
    e.push_back(cmb_psk_at(b[i], s, 0, 1, CMB_SOURCE_SUM, 0, 1));
    sb.check(e[i].cmb_delay_err == (i < 2), $sformatf(
             "plan: window %0d delay error %0d", i, e[i].cmb_delay_err));
    s += b[i].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
    if (i < 2) load_at[i] = s - 64'(int'(20.0 * air.clocks_per_symbol()));
  end
  if ($test$plusargs("model_only")) return;

  sources = '{0: CMB_SOURCE_SUM};
  cmb_cfg.set_model(tau_of[0], 0.0, 0.3, 0.0, 0);
  cmb_program_psk(b, e, sources);
  bus.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  cmb_go(e, first_start);
  for (int i = 0; i < 2; i++) begin
    poll_until(load_at[i]);
    cmb_regs.load_model(models[i+1]);
    bus.read(REG_IRQ_STATUS, data);
    sb.check(data[CmbIrqDelay], $sformatf(
             "IRQ_STATUS %08h after window %0d, delay error bit %0d clear", data, i, CmbIrqDelay));
    bus.write(REG_IRQ_STATUS, 32'(1) << CmbIrqDelay);
  end
  cmb_end(s);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[CmbIrqDelay], $sformatf(
           "IRQ_STATUS %08h: delay error bit set with tau inside the line", data));
endtask
