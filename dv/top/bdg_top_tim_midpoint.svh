// Noise windows through the timing loop at its largest proportional gain, included in the
// environment class

// TIM_KP is 65,535 with shift 0, so noise near full scale drives P_k below one sample, where its
// floor holds it and a midpoint falls on the sample of the next on-time instant. We use R = 2
// without the halfband, where the CIC's gain of 32 clips the noise, so that most output values
// sit at the 12-bit rails and jump between them. The front end is held at unity gain, so the
// exact window and acquisition models give every acquisition field.
//
// The test cannot count the floored periods. The interpolator is specified to 1 LSB, and at this loop
// gain such a difference moves every later instant, so a model's count is not the unit's. The
// unit's input link shows only its ready, which the unit also drops for its output buffer and
// for a period not yet computed.
task automatic test_tim_midpoint_three();
  bdg_tb_code code;
  bdg_expect e[$];
  bdg_desc_t want[$];
  bdg_status_rec r;
  longint unsigned s[$];
  longint unsigned n;
  longint unsigned g;
  longint unsigned guard;
  longint unsigned t;
  int codewords[64];
  int window_i[];
  int window_q[];
  int windows;
  int value;
  int longest;
  longint rail_values;
  longint at_rails;
  int truncated;
  int frames;
  longint rate_limit;

  if (!$value$plusargs("windows=%d", windows)) windows = 12;
  sb.check(windows >= 1 && windows <= SCHED_ENTRIES, $sformatf(
           "%0d windows, the schedule holds 1 to %0d", windows, SCHED_ENTRIES));
  reference_profile();
  prof.cic_ratio = 2;
  prof.hb_enable = 0;
  prof.agc_hold = 1;
  prof.alpha_ratio = 1.0 / 256.0;
  prof.input_noise_rms = 20_000.0;
  prof.design_fir();
  if ($value$plusargs("noise_rms=%d", value)) prof.input_noise_rms = real'(value);
  air.noise_rms = prof.input_noise_rms;
  iq.start(1000.0);
  code = shipped_code(0, 1, 1);
  $display("profile: input noise %.0f rms, output noise %.0f rms at unity gain",
           prof.input_noise_rms, prof.output_noise_rms());

  // Windows long enough for the longest entry at two samples per symbol
  longest = prof.preamble_len + 128 + 2 * (64 + code.payload_symbols());
  g = 64'(prof.group_delay());
  n = 64'(int'(real'(prof.win_sym + longest + 24) * air.clocks_per_symbol()));
  guard = 64'(int'(256.0 * air.clocks_per_symbol()));

  // Expected acquisition of each window, and the share of its samples at the rails
  t = 60_000;
  rail_values = 0;
  at_rails = 0;
  for (int i = 0; i < windows; i++) begin
    s.push_back(t);
    e.push_back(plan_quiet(t));
    e[i].any_outcome = 1;
    exact_window(t, t + g, t + g + n, window_i, window_q);
    foreach (window_i[j]) begin
      at_rails += (window_i[j] == 2047 || window_i[j] == -2048);
      at_rails += (window_q[j] == 2047 || window_q[j] == -2048);
    end
    rail_values += 2 * window_i.size();
    want.push_back(exact_acq(t, window_i, window_q));
    $display("exact: window %0d holds %0d samples, detect %0d index %0d.%0d peak %0d noise %0d", i,
             window_i.size(), want[i].acq.detect, want[i].acq.index, want[i].acq.index_frac,
             want[i].acq.peak, want[i].acq.noise);
    sb.check(want[i].acq.detect, $sformatf("model: window %0d not detected", i));
    sb.add(e[i]);
    t += n + guard;
  end
  $display("model: %0d of %0d rail values at the 12-bit rails", at_rails, rail_values);
  sb.check(
      2 * at_rails >= rail_values, $sformatf(
      "model: %0d of %0d rail values at the rails, expected half or more", at_rails, rail_values));

  // Every modcod entry of page 0 valid, with one or two codewords
  setup_common();
  regs.write_profile(0, prof);
  bus.write(REG_PROF_BASE + PROF_TIM_KP, 32'h0000_FFFF);
  regs.write_code(code);
  for (int i = 0; i < 64; i++) begin
    code.codewords = 1 + i % 2;
    codewords[i]   = code.codewords;
    regs.write_modcod(0, i, code.entry());
  end
  foreach (e[i]) regs.write_entry(e[i].entry, s[i], n, 0.0, 0.0, air.clocks_per_sample, 0);
  sb.check(iq_vif.time_now + 2000 < s[0], $sformatf(
           "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, s[0]));
  commit_schedule();
  enable();
  wait_records(windows, t - iq_vif.time_now + 400_000);

  // Acquisition fields exactly, the entry's codewords, and the integrator within its clamp
  rate_limit = 64'sd1 << 26;
  truncated = 0;
  frames = 0;
  foreach (e[i]) begin
    check_acq(e[i], want[i], $sformatf("window %0d", i));
    r = find_status(e[i]);
    if (r == null) continue;
    sb.check(
        r.detect && !r.flags.no_detect && !r.flags.empty_entry && !r.flags.win_cut &&
            !r.flags.overrun && !r.flags.pm_qpsk && r.dropped == 0,
        $sformatf(
        "window %0d: detect %0d no detection %0d empty entry %0d window cut %0d overrun %0d QPSK in PM %0d dropped %0d, expected a detection only",
        i,
        r.detect,
        r.flags.no_detect,
        r.flags.empty_entry,
        r.flags.win_cut,
        r.flags.overrun,
        r.flags.pm_qpsk,
        r.dropped
        ));
    sb.check(r.frames == codewords[r.modcod_index], $sformatf(
             "window %0d: %0d frames, modcod entry %0d has %0d codewords",
             i,
             r.frames,
             r.modcod_index,
             codewords[r.modcod_index]
             ));
    sb.check(longint'(r.tim_rate) >= -rate_limit && longint'(r.tim_rate) <= rate_limit, $sformatf(
             "window %0d: tim_rate %0d outside the integrator's clamp", i, r.tim_rate));
    truncated += r.flags.truncated;
    frames += r.frames;
  end
  $display("status: %0d of %0d windows truncated, %0d frames", truncated, windows, frames);
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(windows), "CNT_STATUS");
  expect_reg(REG_CNT_DETECTED, 32'hFFFF_FFFF, 32'(windows), "CNT_DETECTED");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(frames), "CNT_FRAMES");
endtask
