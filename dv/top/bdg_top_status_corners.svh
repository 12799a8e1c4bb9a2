// Status record corners: a cycle slip and a window cut, included in the environment class

task automatic test_status_corner(string name);
  if (name == "top_status_slip") test_status_slip();
  else test_status_win_cut();
endtask

// A BPSK burst of two r12_k1024 codewords with a half-cycle carrier step in the middle of
// codeword 0's payload. BPSK decisions hide the step from the carrier loop, so codeword 0 is
// lost from there on, the unique word of codeword 1 finds the half turn and counts one slip,
// and codeword 1 decodes. The model predicts the slips from the same samples.
task automatic test_status_slip();
  bdg_burst b[$];
  bdg_expect e;
  longint unsigned s;
  longint unsigned n;
  int step_symbol;
  int parity_fail;
  int crc_fail;

  reference_profile();
  prof.payload_qpsk = 0;
  codes.push_back(shipped_code(0, 0, 2));
  gen.add_code(codes[0], 5);
  iq.start(1000.0);
  iq.jitter_max = 2;
  s = 40_000;
  b.push_back(new_burst(600, 1));
  n = window_clocks(b[0]);
  plan(b[0], s, n, 0, e);

  // The step falls between two symbols, half way through the payload
  step_symbol = prof.preamble_len + HEADER_SYMBOLS + UW_SYMBOLS + codes[0].payload_symbols() / 2;
  b[0].phase_step_cycles = 0.5;
  b[0].phase_step_time = b[0].arrival_time + (real'(step_symbol) - 0.5) * b[0].symbol_period;
  iq.add_burst(b[0]);
  $display("%s", b[0].sprint());
  $display("slip: half-cycle carrier step before symbol %0d of %0d", step_symbol,
           b[0].total_symbols());
  predict(e);
  check_model(e, 0);
  sb.check(e.model_slips == 1, $sformatf("model: %0d slips, expected 1", e.model_slips));
  sb.check(!e.model_parity_ok[0] && e.model_parity_ok[1], $sformatf(
           "model: parity %0d and %0d, expected codeword 0 lost and codeword 1 decoded",
           e.model_parity_ok[0],
           e.model_parity_ok[1]
           ));
  e.expect_slips = e.model_slips;
  sb.add(e);
  parity_fail = 0;
  crc_fail = 0;
  foreach (e.model_parity_ok[c]) begin
    parity_fail += !e.model_parity_ok[c];
    crc_fail += !e.model_crc_ok[c];
  end

  directed_program(b);
  commit_schedule();
  enable();
  wait_records(1, s + n + 400_000 - iq_vif.time_now);
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'd2, "CNT_FRAMES");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'(parity_fail), "CNT_PARITY_FAIL");
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'(crc_fail), "CNT_CRC_FAIL");
endtask

// The next entry starts while the front end's output still lacks the last 40 symbols of the
// burst, so the cut ends the window before the burst. The demapper never gets the last symbol
// and sends no burst done, so the replay ends the burst only once the window's storage is
// final, which is at the cut. The cut therefore always comes before the END and the status
// record must carry it, with truncated set. The last codeword lacks the LLRs of the erased
// tail, so its frame record has truncated set and the first one's has it clear. The second
// window holds noise and the tail of the first burst.
task automatic test_status_win_cut();
  bdg_burst b[$];
  bdg_expect e;
  bdg_expect quiet;
  longint unsigned s;
  longint unsigned n;
  longint unsigned cut;
  longint unsigned quiet_clocks;
  real last_symbol;
  int missing;
  bit [31:0] data;

  directed_setup();
  iq.jitter_max = 2;
  s = 40_000;
  missing = 40;
  b.push_back(new_burst(600, 1));
  n = window_clocks(b[0]);
  plan(b[0], s, n, 0, e);
  last_symbol = b[0].arrival_time + real'(b[0].total_symbols() - 1) * b[0].symbol_period;
  cut = longint'(last_symbol - real'(missing) * b[0].symbol_period) + 64'(prof.group_delay());
  e.win_cut = 1;
  e.truncated = 1;

  // The model erases a few symbols more than the window loses, for the timing interpolator
  e.erase_from = b[0].total_symbols() - missing - 4;
  iq.add_burst(b[0]);
  $display("%s", b[0].sprint());
  $display("win_cut: window of %0d clocks cut at %0d, %0d clocks before its end", n, cut,
           s + n - cut);
  predict(e);
  check_model(e);
  sb.add(e);

  b.push_back(new_burst(600, 0));
  quiet_clocks = 64'(int'(real'(prof.win_sym + prof.preamble_len + 64) * air.clocks_per_symbol()));
  plan(b[1], cut, quiet_clocks, 0, quiet);
  predict_noise(quiet);
  quiet.expect_frames = 0;
  quiet.no_detect = 1;
  quiet.burst = null;
  sb.add(quiet);

  directed_program(b);
  commit_schedule();
  enable();
  wait_records(2, cut + quiet_clocks + 400_000 - iq_vif.time_now);
  bus.read(REG_IRQ_STATUS, data);
  sb.check(data[IRQ_WIN_CUT], "IRQ_STATUS.WIN_CUT not set by the cut");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(b[0].code.codewords), "CNT_FRAMES");
endtask
