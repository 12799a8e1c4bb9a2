// Profile check and truncated bursts, included in the environment class

// CRC fields that a frame record of the model's decode would carry
function void model_crc_fields(bdg_expect e, bdg_tb_code code, bit randomized[]);
  bit scramble[];
  bit block[];
  bit [31:0] received;
  int k;
  k = code.info_bits();
  bdg_lfsr::bits(air.derand_poly, air.derand_seed, k, scramble);
  block = new[k];
  foreach (block[n]) block[n] = randomized[n] ^ scramble[n];
  for (int b = 0; b < 32; b++) received[b] = block[k-32+b];
  e.model_crc_computed.push_back(bdg_crc32::of_bits(block, k - 32));
  e.model_crc_received.push_back(received);
endfunction

// Expectation of an entry without a burst, on the next slot. Its config_err comes from the
// model's profile check.
function bdg_expect entry_without_burst(int profile, longint unsigned start, bit pm,
                                        bit config_err);
  bdg_expect x;
  x = new();
  x.burst_id = burst_count & 8'hFF;
  x.entry = slot_count % SCHED_ENTRIES;
  x.profile = profile;
  x.page = 0;
  x.win_time = start;
  x.carrier_pm = pm;
  x.config_err = config_err;
  x.expect_frames = 0;
  x.burst = null;
  burst_count++;
  slot_count++;
  return x;
endfunction

// A configuration error's status record holds the descriptor's ids and the profile's carrier
// mode, the config_err flag alone, and zeros from acquisition and the chain
function void check_config_error_record(bdg_expect x);
  bdg_status_rec r;
  bdg_flags_t only;
  string who;
  who = $sformatf("burst %0d (entry %0d) config error record", x.burst_id, x.entry);
  foreach (sb.status_records[i])
  if (sb.status_records[i].burst_id == x.burst_id && sb.status_records[i].entry == x.entry)
    r = sb.status_records[i];
  sb.check(r != null, $sformatf("%s: not received", who));
  if (r == null) return;
  only = '0;
  only.config_err = 1;
  sb.check(
      r.flags == only && !r.detect && !r.locked && r.carrier_pm == x.carrier_pm &&
          r.modcod_index == 0 && r.frames == 0 && r.frames_crc_ok == 0 && r.frames_parity_ok == 0,
      $sformatf(
      "%s: flags %09b detect %0d locked %0d carrier %0d modcod %0d frames %0d/%0d/%0d, expected config error alone and carrier %0d",
      who,
      r.flags,
      r.detect,
      r.locked,
      r.carrier_pm,
      r.modcod_index,
      r.frames,
      r.frames_crc_ok,
      r.frames_parity_ok,
      x.carrier_pm
      ));
  sb.check(
      r.win_time == x.win_time && r.arrival_offset == 32'(-x.win_time) && r.peak == 0 &&
          r.noise == 0 && r.peak_bin == 0 && r.peak_hyp == 0 && r.index == 0 &&
          r.index_frac == 0 && r.freq == 0 && r.phase == 0 && r.amplitude == 0,
      $sformatf(
      "%s: window time %0d offset %0d, acquisition fields %0d %0d %0d %0d %0d %0d %0d %0d %0d, expected all zero",
      who,
      r.win_time,
      r.arrival_offset,
      r.peak,
      r.noise,
      r.peak_bin,
      r.peak_hyp,
      r.index,
      r.index_frac,
      r.freq,
      r.phase,
      r.amplitude
      ));
  sb.check(
      r.snr_pre == 0 && r.snr_pay == 0 && r.pll_freq == 0 && r.tim_rate == 0 && r.slips == 0 &&
          r.hdr_margin == 0 && r.dropped == 0,
      $sformatf(
      "%s: chain fields %0d %0d %0d %0d %0d %0d %0d, expected all zero",
      who,
      r.snr_pre,
      r.snr_pay,
      r.pll_freq,
      r.tim_rate,
      r.slips,
      r.hdr_margin,
      r.dropped
      ));
endfunction

// -------------------------------------------------------------------------
// PM window rule
// -------------------------------------------------------------------------

// A PM profile needs W of at least 8 N chips. W is a multiple of 32, so we test both sides of
// the rule with the values it can take. Profile 1 is at the limit (N = 4, W = 32) and carries
// a burst. Profile 2 is one chip below (W = 31, which also fails the multiple of 32), and
// profile 3 fails the window rule alone by the smallest step W allows (N = 5, W = 32, 8 chips
// short). Profile 0 is the PSK reference with N = 16 in CARRIER, which the PSK mode ignores.
// One invalid entry starts inside the PM burst's window and must not cut it, and one starts
// in the past and must not count as missed. Profile 2 is then rewritten as the narrow window
// of the acquisition chapter's table (N = 16, W = 32) for one more entry.
task automatic test_pm_window_rule();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect invalid[$];
  bdg_pm_burst pb;
  bdg_burst psk;
  bdg_profile_cfg p;
  longint unsigned s;
  longint unsigned deadline;
  bit valid[4];
  bit [31:0] data;
  bit [15:0] carrier_at;

  pm_setup();
  void'(pm_profile(1, 4, 1.0));
  p = pm_profile(2, 4, 1.0);
  p.win_sym = 31;
  p = pm_profile(3, 5, 1.0);
  p.win_sym = 32;
  valid[0] = bdg_spec_rules::profile_valid(prof, 0, 16);
  for (int i = 1; i < 4; i++)
    valid[i] = bdg_spec_rules::profile_valid(pm_profiles[i], 1, pm_sc_of[i]);
  $display("window rule: model's profile check gives valid %0d %0d %0d %0d for profiles 0 to 3",
           valid[0], valid[1], valid[2], valid[3]);
  sb.check(valid[0] && valid[1] && !valid[2] && !valid[3], $sformatf(
           "model: profiles 0 to 3 valid %0d %0d %0d %0d, the test needs 1 1 0 0",
           valid[0],
           valid[1],
           valid[2],
           valid[3]
           ));

  // Slots 0 to 3 hold the PM burst at the limit, the two invalid profiles and the PSK burst
  s  = 40_000;
  pb = pm_new_burst(1, pm_es_for(6.0, 1000), 1000, 1);
  b.push_back(pb);
  e.push_back(pm_burst_at(pb, s));
  invalid.push_back(entry_without_burst(2, s + pb.win_length / 2, 1, !valid[2]));
  invalid.push_back(entry_without_burst(3, 1000, 1, !valid[3]));
  foreach (invalid[i]) e.push_back(invalid[i]);
  s += pb.win_length + 64'(int'(64.0 * air.clocks_per_symbol()));
  psk = new_burst(600, 1, 10);
  b.push_back(psk);
  e.push_back(psk_burst_at(psk, s));
  s += psk.win_length;
  if ($test$plusargs("model_only")) return;

  foreach (e[i]) sb.add(e[i]);
  pm_program(b);
  foreach (invalid[i])
    regs.write_entry(invalid[i].entry, invalid[i].win_time, 1000, 0.0, 0.0, air.clocks_per_sample,
                     invalid[i].profile);
  carrier_at = REG_PROF_BASE + 16'(PROF_CARRIER);
  bus.write(carrier_at, {19'h0, 5'd16, 7'h0, 1'b0});
  sb.check(iq_vif.time_now + 2000 < b[0].win_start, $sformatf(
           "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, b[0].win_start
           ));
  commit_schedule();
  enable();

  // Once slot 1 is taken, profile 2 becomes N = 16 with W = 32 for slot 4
  deadline = s + 400_000;
  do begin
    bus.wait_clocks(200);
    host.poll();
    bus.read(REG_SCHED_CONS, data);
  end while (data[4:0] < 2 && iq_vif.time_now < deadline);
  sb.check(data[4:0] >= 2 && data[4:0] < 4, $sformatf(
           "SCHED_CONS %0d while the PSK window is ahead, expected 2 or 3", data[4:0]));
  p = pm_profile(2, 16, 0.8);
  p.win_sym = 32;
  valid[2] = bdg_spec_rules::profile_valid(p, 1, 16);
  sb.check(!valid[2], "model: N = 16 with W = 32 is a valid PM profile");
  pm_write_profile(2);
  invalid.push_back(entry_without_burst(2, s + 1000, 1, !valid[2]));
  sb.add(invalid[$]);
  regs.write_entry(invalid[$].entry, invalid[$].win_time, 1000, 0.0, 0.0, air.clocks_per_sample, 2);
  commit_schedule();
  wait_records(e.size() + 1, deadline - iq_vif.time_now);

  foreach (invalid[i]) check_config_error_record(invalid[i]);
  expect_reg(REG_SCHED_CONS, 32'h1F, 32'd5, "SCHED_CONS");
  expect_reg(REG_CNT_OPENED, 32'hFFFF_FFFF, 32'd2, "CNT_OPENED");
  expect_reg(REG_CNT_MISSED, 32'hFFFF_FFFF, 32'd0, "CNT_MISSED");
  expect_reg(REG_CNT_DETECTED, 32'hFFFF_FFFF, 32'd2, "CNT_DETECTED");
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'd5, "CNT_STATUS");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(pb.code.codewords + psk.code.codewords),
             "CNT_FRAMES");
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'd0, "CNT_CRC_FAIL");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'd0, "CNT_PARITY_FAIL");
  expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'd0, "CNT_DROPPED");
  expect_reg(REG_PAGE0_INFLIGHT, 32'hFFFF, 32'd0, "PAGE0_INFLIGHT");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[IRQ_WIN_CUT] && !data[IRQ_MISSED], $sformatf(
           "IRQ_STATUS %03h: WIN_CUT %0d MISSED %0d, expected both clear",
           data[9:0],
           data[IRQ_WIN_CUT],
           data[IRQ_MISSED]
           ));
endtask

// -------------------------------------------------------------------------
// Truncated bursts
// -------------------------------------------------------------------------

// The window's last input sample is the instant of symbol last_symbol. The block's symbols
// stop one or two short of it, because the interpolator needs the samples after an instant,
// so the model erases from 4 symbols before it, and the flags it predicts must not change
// anywhere up to 2 symbols past it.
function void truncate_at(bdg_burst b, bdg_expect x, int last_symbol, int preamble_len);
  bit late[$];
  x.truncated  = 1;
  x.erase_from = last_symbol - 4;
  bdg_spec_rules::truncated_flags(last_symbol + 2, preamble_len, b.code.codewords,
                                  b.code.payload_symbols(), late);
  bdg_spec_rules::truncated_flags(x.erase_from, preamble_len, b.code.codewords,
                                  b.code.payload_symbols(), x.model_truncated);
  sb.check(late == x.model_truncated, $sformatf(
           "burst %0d: a window ending at symbol %0d is too close to a codeword's end",
           x.burst_id,
           last_symbol
           ));
endfunction

// Entry length that ends the window at a symbol's instant. The window's first sample is the
// input at the entry's start once the group delay is counted.
function longint unsigned length_to(bdg_burst b, real symbol_instant);
  return longint'($ceil(b.arrival_time + symbol_instant * b.symbol_period)) - b.win_start;
endfunction

function string flag_list(bit flags[$]);
  string text;
  text = "";
  foreach (flags[c]) text = {text, $sformatf("%0d", flags[c])};
  return text;
endfunction

// Four QPSK bursts of three r12_k1024 codewords, each window ending at one place: in the
// middle of the second codeword's payload, 8 symbols into the second codeword's unique word
// (just past the first codeword's last payload symbol), 6 symbols before the first codeword's
// last payload symbol, and 16 symbols before the end of the header. A fifth burst ends in the
// header too, but its header names modcod index 9, which is never written, so the burst is
// skipped with empty_entry and no frame.
task automatic test_truncated_psk();
  bdg_burst b[$];
  bdg_expect x;
  longint unsigned s;
  longint unsigned n;
  bdg_tb_code empty;
  int last_symbol[5];
  int header_end;
  int codeword;
  int parity_fail;
  int crc_fail;
  int frames;

  reference_profile();
  codes.push_back(shipped_code(0, 1, 3));
  gen.add_code(codes[0], 5);
  empty = shipped_code(0, 1, 3);
  gen.add_code(empty, 9);
  iq.start(1000.0);
  iq.jitter_max = 2;
  header_end = prof.preamble_len + HEADER_SYMBOLS;
  codeword = UW_SYMBOLS + codes[0].payload_symbols();
  last_symbol = '{
      header_end + codeword + UW_SYMBOLS + codes[0].payload_symbols() / 2,
      header_end + codeword + 8,
      header_end + codeword - 6,
      header_end - 16,
      header_end - 16
  };

  s = 40_000;
  parity_fail = 0;
  crc_fail = 0;
  frames = 0;
  foreach (last_symbol[i]) begin
    b.push_back(new_burst(600, 1));
    if (i == 4) begin
      b[i].code_pick = 1;
      gen.build(b[i]);
    end
    n = window_clocks(b[i]);
    plan(b[i], s, n, 0, x);
    truncate_at(b[i], x, last_symbol[i], prof.preamble_len);
    iq.add_burst(b[i]);
    predict(x);
    check_model(x, 0);
    if (i == 4) begin
      x.expect_frames = 0;
      x.empty_entry   = 1;
      x.check_modcod  = 1;
    end else
      foreach (x.model_truncated[c]) begin
        if (!x.model_truncated[c])
          sb.check(x.model_parity_ok[c], $sformatf(
                   "model: burst %0d whole codeword %0d not decoded", x.burst_id, c));
        parity_fail += !x.model_parity_ok[c];
        crc_fail += !x.model_crc_ok[c];
      end
    if (x.expect_frames) frames += b[i].code.codewords;
    $display("%s", b[i].sprint());
    $display("truncated: burst %0d window ends at symbol %0d of %0d, model flags %s", x.burst_id,
             last_symbol[i], b[i].total_symbols(), flag_list(x.model_truncated));
    sb.add(x);

    // The entry ends early, and the next window starts once the whole burst is off the air
    b[i].win_length = length_to(b[i], real'(last_symbol[i]));
    s += n + 64'(int'(64.0 * air.clocks_per_symbol()));
  end
  if ($test$plusargs("model_only")) return;

  directed_program(b);
  commit_schedule();
  enable();
  wait_records(b.size(), s + 400_000 - iq_vif.time_now);
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(b.size()), "CNT_STATUS");
  expect_reg(REG_CNT_OPENED, 32'hFFFF_FFFF, 32'(b.size()), "CNT_OPENED");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(frames), "CNT_FRAMES");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'(parity_fail), "CNT_PARITY_FAIL");
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'(crc_fail), "CNT_CRC_FAIL");
endtask

// A PM burst at N = 2 of three codewords whose window ends half way through the second
// codeword's unique word, so the first codeword is whole and the other two get no LLR at all.
// The model decodes those two from zero LLRs.
task automatic test_truncated_pm();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_pm_burst pb;
  bdg_tb_code three;
  longint unsigned s;
  int last_symbol;
  int first_erased_payload;
  int llr[];
  bit randomized[];
  int iterations;
  bit parity_ok;
  bit [31:0] received;
  int parity_fail;
  int crc_fail;
  localparam int ThreeModcod = 11;

  pm_setup();
  three = pm_small_code("pm_r25_k128_c3", 0, 3);
  gen.add_code(three, ThreeModcod);
  void'(pm_profile(1, 2, 1.0));
  s  = 40_000;
  pb = pm_new_burst(1, pm_es_for(6.0, 1000), 1000, 1, 10, 0, gen.codes.size() - 1);
  b.push_back(pb);
  e.push_back(pm_burst_at(pb, s));

  last_symbol = air.preamble_len + HEADER_SYMBOLS + UW_SYMBOLS + three.payload_symbols() +
      UW_SYMBOLS / 2;
  truncate_at(pb, e[0], last_symbol, air.preamble_len);
  first_erased_payload = air.preamble_len + HEADER_SYMBOLS + 2 * UW_SYMBOLS +
      three.payload_symbols();
  sb.check(first_erased_payload > last_symbol + 2, "the window reaches codeword 1's payload");

  // Whole codewords are held to the truth, flagged ones to the decode of zero LLRs
  parity_fail = 0;
  crc_fail = 0;
  foreach (e[0].model_truncated[c]) begin
    if (e[0].model_truncated[c]) begin
      llr = new[three.tx_bits()];
      foreach (llr[i]) llr[i] = 0;
      three.decode_air(llr, e[0].iter_cap, 12, randomized, iterations, parity_ok);
      e[0].model_parity_ok[c] = parity_ok;
      e[0].model_iterations[c] = iterations;
      e[0].model_crc_ok[c] = model_crc_ok(three, randomized);
      model_crc_fields(e[0], three, randomized);
      $display("PM model: burst %0d codeword %0d erased, parity %0d after %0d iterations",
               pb.burst_id, c, parity_ok, iterations);
    end else begin
      for (int k = 0; k < 32; k++) received[k] = pb.frames[c].block[three.info_bits()-32+k];
      e[0].model_crc_computed.push_back(bdg_crc32::of_bits(
                                        pb.frames[c].block, three.info_bits() - 32));
      e[0].model_crc_received.push_back(received);
    end
    parity_fail += !e[0].model_parity_ok[c];
    crc_fail += !e[0].model_crc_ok[c];
  end
  $display("truncated: PM burst %0d window ends at symbol %0d of %0d, model flags %s", pb.burst_id,
           last_symbol, pb.total_symbols(), flag_list(e[0].model_truncated));
  pb.win_length = length_to(pb, real'(last_symbol * pb.chips_per_symbol()));
  s += pm_window_clocks(pb);
  if ($test$plusargs("model_only")) return;

  foreach (e[i]) sb.add(e[i]);
  pm_program(b);
  regs.write_modcod(0, ThreeModcod, three.entry());
  commit_schedule();
  enable();
  wait_records(1, s - iq_vif.time_now + 400_000);
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'd1, "CNT_STATUS");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(three.codewords), "CNT_FRAMES");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'(parity_fail), "CNT_PARITY_FAIL");
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'(crc_fail), "CNT_CRC_FAIL");
endtask
