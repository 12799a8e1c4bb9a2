// Longest burst a modcod entry allows, under a Doppler ramp, included in the environment class

// 31 codewords of r12_k16384 in BPSK after a 1,024-symbol preamble (1,018,944 symbols) at
// 25 Msym/s from 100 Msps and Es/N0 0 dB. The residual Doppler rate left after the front-end NCO is
// 1e-7 cycles per symbol squared, so the carrier the loop sees moves by about 0.1 cycles per
// symbol over the burst. No symbol-rate error is drawn, so the timing loops of the model and the
// block track noise only.
task automatic test_burst_1e6_symbols();
  bdg_burst b[$];
  bdg_expect e;
  longint unsigned s;
  longint unsigned n;
  longint unsigned first_start;
  real ramp;
  real symbol_clocks;
  int codewords;
  int esn0;
  int value;
  bit model_only;

  reference_profile();
  if (!$value$plusargs("codewords=%d", codewords)) codewords = 31;
  if (!$value$plusargs("esn0_centi_db=%d", esn0)) esn0 = 0;
  if (!$value$plusargs("ramp_nano=%d", value)) value = 100;
  ramp = real'(value) * 1e-9;
  model_only = $test$plusargs("model_only");
  prof.preamble_len = 1024;
  prof.seg_len = 16;
  prof.fft_log2 = 7;
  prof.win_sym = 64;
  prof.nominal_esn0_db = real'(esn0) / 100.0;
  prof.payload_qpsk = 0;
  prof.pll_pre_bn = 0.01;
  prof.pll_trk_bn = 0.001;
  prof.tim_bn = 0.002;

  // At the profile's defaults the decoder misses codewords near 0 dB: llr_scale 16 truncates its
  // messages, and 128-symbol M2M4 blocks scatter the payload gain by about a third
  if (!$value$plusargs("llr_scale=%d", value)) value = 40;
  prof.llr_scale = value;
  if (!$value$plusargs("m2m4_log2=%d", value)) value = 10;
  prof.m2m4_log2 = value;

  // Lock threshold of the tracking section's table for bursts down to 0 dB
  prof.lock_threshold = 112;
  prof.agc_target = int'(1.6 * prof.output_noise_rms());
  prof.design_fir();
  air.preamble_len = prof.preamble_len;
  codes.push_back(shipped_code(2, 0, codewords));
  gen.add_code(codes[0], 3);
  codes[0].describe();

  iq.start(1000.0);
  iq.jitter_max = 2;
  memory.aw_ready_pct = 70;
  memory.w_ready_pct = 80;
  memory.b_latency_max = 12;
  frame_size = 65536;
  first_start = 40_000;
  s = first_start;
  b.push_back(new_burst(esn0, 1, 0));

  // Residual rate replaces the drawn one, and the residual frequency starts within a bin
  n = window_clocks(b[0]);
  plan(b[0], s, n, 0, e);
  symbol_clocks  = air.clocks_per_symbol();
  b[0].true_rate = b[0].predicted_rate + ramp / (symbol_clocks * symbol_clocks);
  iq.add_burst(b[0]);
  $display("%s", b[0].sprint());
  $display(
      "long burst: %0d codewords, %0d symbols, window of %0d clocks, residual carrier %.3e to %.3e cycles per symbol",
      codewords, b[0].total_symbols(), n, b[0].residual_cycles_per_symbol(
      b[0].arrival_time, symbol_clocks), b[0].residual_cycles_per_symbol(
      b[0].arrival_time + real'(b[0].total_symbols()) * b[0].symbol_period, symbol_clocks));
  sb.check(n < 64'h1_0000_0000, $sformatf("window of %0d clocks does not fit LENGTH", n));
  predict(e);
  sb.add(e);
  check_model(e);
  if (model_only) return;

  setup_common();
  regs.write_profile(0, prof);
  load_code(codes[0], 0, 3);
  bus.write(REG_DEC_CTRL, 32'h0000_0C19);
  regs.write_entry(b[0].entry, b[0].win_start, b[0].win_length, b[0].predicted_freq,
                   b[0].predicted_rate, air.clocks_per_sample, 0);
  sb.check(iq_vif.time_now + 2000 < first_start, $sformatf(
           "set-up ran to time %0d, past the window at %0d", iq_vif.time_now, first_start));
  commit_schedule();
  enable();
  wait_records(1, s + n - iq_vif.time_now + 400_000);
  $display("long burst: status record read at clock %0d, %0d clocks after the window's end",
           iq_vif.time_now, longint'(iq_vif.time_now) - longint'(s + n));
  sb.check(sb.frames_seen == codewords, $sformatf(
           "%0d frame records, expected %0d", sb.frames_seen, codewords));
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(codewords), "CNT_FRAMES");
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'd1, "CNT_STATUS");
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'd0, "CNT_CRC_FAIL");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'd0, "CNT_PARITY_FAIL");
  expect_reg(REG_CNT_OVERRUN, 32'hFFFF_FFFF, 32'd0, "CNT_OVERRUN");
endtask
