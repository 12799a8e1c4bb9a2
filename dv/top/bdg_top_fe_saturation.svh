// PSK bursts with the front end's rails in their clamps, included in the environment class

// QPSK bursts at 16.7 Msym/s from 200 Msps (R = 3, halfband on) with the CIC normalization
// and the FIR's DC gain well above the usual levels, so that all four rail stages clamp on both
// rails and both signs. The model clamps as the front end does. Each burst must reach every
// clamp at least 20 times and clamp 5 % of the FIR's rail values in the model, so the test
// fails if its stimulus stops reaching them. +sat_shift, +sat_gain, +sat_fir_centi (DC gain
// x 100) and +sat_noise (input noise rms) change the levels.
task automatic test_fe_saturation();
  bdg_burst b[$];
  bdg_expect e;
  longint unsigned s;
  longint unsigned n;
  longint unsigned first_start;
  int bursts;
  int esn0;
  int value;
  int least;
  int share_pct;
  longint stage_clamped;
  longint stage_values;
  string name;

  if (!$value$plusargs("bursts=%d", bursts)) bursts = 2;
  if (!$value$plusargs("esn0_centi_db=%d", esn0)) esn0 = 600;
  least = 20;
  share_pct = 5;
  reference_profile();
  prof.input_rate = 200.0e6;
  prof.cic_ratio = 3;
  prof.cic_shift = 2;
  prof.cic_gain = 40000;
  prof.fir_dc_gain = 1.35;
  prof.input_noise_rms = 1400.0;
  if ($value$plusargs("sat_shift=%d", value)) prof.cic_shift = value;
  if ($value$plusargs("sat_gain=%d", value)) prof.cic_gain = value;
  if ($value$plusargs("sat_fir_centi=%d", value)) prof.fir_dc_gain = real'(value) / 100.0;
  if ($value$plusargs("sat_noise=%d", value)) prof.input_noise_rms = real'(value);
  prof.symbol_rate = 200.0e6 / real'(4 * prof.cic_ratio);
  air.noise_rms = prof.input_noise_rms;
  prof.agc_target = int'(1.6 * prof.output_noise_rms());
  prof.design_fir();
  air.samples_per_symbol = prof.input_samples_per_symbol();
  air.clocks_per_sample  = prof.clock_hz / prof.input_rate;
  $display(
      "profile: R %0d cic_shift %0d cic_gain %0d FIR DC gain %.2f agc_target %0d group delay %0d",
      prof.cic_ratio, prof.cic_shift, prof.cic_gain, prof.fir_dc_gain, prof.agc_target,
      prof.group_delay());
  codes.push_back(shipped_code(0, 1, 2));
  gen.add_code(codes[0], 5);
  iq.start(1000.0);
  iq.jitter_max = 2;

  first_start = 60_000;
  s = first_start;
  for (int i = 0; i < bursts; i++) begin
    b.push_back(new_burst(esn0, 1));
    n = window_clocks(b[i]);
    plan(b[i], s, n, 0, e);
    iq.add_burst(b[i]);
    predict(e);
    sb.add(e);
    $display("%s", b[i].sprint());
    check_model(e);

    // Every stage on both rails and both signs, and the FIR's share of clamped values
    for (int stage = 0; stage < bdg_fe_model::Stages; stage++) begin
      name = bdg_fe_model::stage_name(stage);
      for (int rail = 0; rail < 2; rail++)
      for (int sign = 0; sign < 2; sign++)
      sb.check(predict_fe.clamped[stage][rail][sign] >= least, $sformatf(
               "model: burst %0d %s clamp %s%s reached by %0d values, expected %0d or more",
               b[i].burst_id,
               name,
               sign ? "-" : "+",
               rail ? "Q" : "I",
               predict_fe.clamped[stage][rail][sign],
               least
               ));
    end
    stage_clamped = predict_fe.clamped_sum(bdg_fe_model::StageFir);
    stage_values  = 2 * predict_fe.rail_values[bdg_fe_model::StageFir];
    sb.check(100 * stage_clamped >= share_pct * stage_values, $sformatf(
             "model: burst %0d FIR clamps %0d of %0d rail values, expected %0d %% or more",
             b[i].burst_id,
             stage_clamped,
             stage_values,
             share_pct
             ));
    s += n + 64'(int'(256.0 * air.clocks_per_symbol()));
  end
  if ($test$plusargs("model_only")) return;

  directed_program(b);
  bus.write(REG_DEC_CTRL, 32'h0000_0C19);
  sb.check(iq_vif.time_now + 2000 < first_start, $sformatf(
           "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, first_start));
  commit_schedule();
  enable();
  wait_records(bursts, s - iq_vif.time_now + 400_000);
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(sb.frames_seen), "CNT_FRAMES");
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(bursts), "CNT_STATUS");
  expect_reg(REG_CNT_DETECTED, 32'hFFFF_FFFF, 32'(bursts), "CNT_DETECTED");
endtask
