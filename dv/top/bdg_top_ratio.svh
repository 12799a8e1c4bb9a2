// PSK profiles at CIC ratios above 1, and A-only bursts on them, included in the environment class

// CIC normalization for a profile at ratio R, with R^5 cic_gain / 2^(cic_shift + 15) close to
// 2 sqrt(R). At a fixed input noise and Es/N0 the symbol's amplitude per input sample falls
// as 1/sqrt(R), so this keeps the front end's output at the level of the reference profile
// (2 at R = 1). A lower level is not safe: the timing detector's shift by 2^12 then leaves
// a bias that walks the loop off (see top_psk_ratio_r50_low).
function automatic void cic_normalize(bdg_profile_cfg p, real scale = 1.0);
  real norm;
  real power;
  norm = 2.0 * $sqrt(real'(p.cic_ratio)) * scale;
  power = $pow(real'(p.cic_ratio), 5.0);
  p.cic_shift = int'($floor($ln(power / norm) / $ln(2.0))) + 1;
  if (p.cic_shift < 0) p.cic_shift = 0;
  p.cic_gain = int'(32768.0 * norm * $pow(2.0, real'(p.cic_shift)) / power + 0.5);
  if (p.cic_gain > 65535) p.cic_gain = 65535;
endfunction

// Bursts at 200 / (4 R) Msym/s with R from +ratio (4 unless given), the halfband on and
// profile 0 set by cic_normalize. +cic_level=N scales its normalization by N / 100.
task automatic test_psk_ratio();
  bdg_burst b[$];
  bdg_expect e;
  longint unsigned s;
  longint unsigned first_start;
  int ratio;
  int bursts;
  int level;

  if (!$value$plusargs("ratio=%d", ratio)) ratio = 4;
  if (!$value$plusargs("bursts=%d", bursts)) bursts = 3;
  if (!$value$plusargs("cic_level=%d", level)) level = 100;
  reference_profile();
  prof.symbol_rate = 200.0e6 / real'(4 * ratio);
  prof.input_rate  = 200.0e6;
  prof.cic_ratio   = ratio;
  cic_normalize(prof, real'(level) / 100.0);
  prof.agc_target = int'(1.6 * prof.output_noise_rms());
  prof.design_fir();
  air.samples_per_symbol = prof.input_samples_per_symbol();
  air.clocks_per_sample  = prof.clock_hz / prof.input_rate;
  $display("profile: R %0d cic_shift %0d cic_gain %0d agc_target %0d group delay %0d", ratio,
           prof.cic_shift, prof.cic_gain, prof.agc_target, prof.group_delay());
  codes.push_back(shipped_code(0, 1, 1));
  gen.add_code(codes[0], 5);
  iq.start(1000.0);

  first_start = 60_000;
  s = first_start;
  for (int i = 0; i < bursts; i++) begin
    b.push_back(new_burst(600, 1, 10));
    plan(b[i], s, window_clocks(b[i]), 0, e);
    iq.add_burst(b[i]);
    predict(e);
    sb.add(e);
    $display("%s", b[i].sprint());
    check_model(e);
    s += b[i].win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  if ($test$plusargs("model_only")) return;

  directed_program(b);
  sb.check(iq_vif.time_now + 2000 < first_start, $sformatf(
           "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, first_start));
  commit_schedule();
  enable();
  wait_records(bursts, s - iq_vif.time_now + 400_000);
endtask
