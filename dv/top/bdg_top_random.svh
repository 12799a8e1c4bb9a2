// Constrained-random bursts over a modcod table of shipped codes, included in the environment

// Modcod table of the random test: shipped code, modulation, codewords per burst and the
// Es/N0 range in hundredths of a dB where the model decodes with margin
typedef struct {
  int shipped;
  bit qpsk;
  int codewords;
  int esn0_low;
  int esn0_high;
} random_entry_t;

random_entry_t random_table[$];

function void random_entry(int shipped, bit qpsk, int codewords, int esn0_low, int esn0_high);
  random_entry_t entry;
  entry = '{shipped, qpsk, codewords, esn0_low, esn0_high};
  random_table.push_back(entry);
endfunction

// With +in_turn the bursts take the table's entries in turn. +table=long takes in turn the
// codes and modulations left out of the default table, because their bursts run to 35,000
// symbols.
bit random_in_turn;
int random_turn;

function void random_table_fill();
  string table_name;
  random_in_turn = $test$plusargs("in_turn");
  if ($value$plusargs("table=%s", table_name) && table_name == "long") begin
    random_in_turn = 1;
    random_entry(2, 0, 1, 500, 800);
    random_entry(2, 1, 1, 600, 850);
    random_entry(5, 0, 1, 500, 800);
    random_entry(5, 1, 1, 700, 900);
    random_entry(4, 0, 1, 500, 800);
    random_entry(8, 0, 1, 550, 800);
    return;
  end
  random_entry(0, 0, 2, 500, 800);
  random_entry(0, 1, 3, 600, 850);
  random_entry(3, 1, 2, 700, 900);
  random_entry(3, 0, 1, 500, 800);
  random_entry(6, 1, 2, 750, 950);
  random_entry(6, 0, 2, 550, 800);
  random_entry(1, 1, 1, 600, 850);
  random_entry(1, 0, 1, 500, 800);
  random_entry(4, 1, 1, 700, 900);
  random_entry(7, 0, 1, 550, 800);
  random_entry(7, 1, 2, 750, 950);
  random_entry(8, 1, 1, 750, 950);
endfunction

// Largest symbol-rate error over a whole burst, in ppm times symbols (0.13 symbol)
localparam longint RandomDriftLimit = 130_000;

int random_esn0_low[$];
int random_esn0_high[$];

// The generator draws every scalar; draws whose Es/N0 is outside the picked entry's range or
// whose rate error drifts too far over that entry's burst are drawn again
function bdg_burst random_burst();
  bdg_burst b;
  bdg_tb_code code;
  longint total;
  int tries;
  bit ok;
  b = new();
  b.code_count = codes.size();
  b.esn0_min_centi_db = 500;
  b.esn0_max_centi_db = 950;
  b.residual_max_milli_bin = 3000;
  b.rate_residual_max_ppm = 1000;
  b.rate_error_max_ppm = 50;
  b.doppler_max_hz = 200000;
  b.doppler_rate_max_hz_s = 2000000;
  b.arrival_max_half_symbols = 2 * prof.win_sym - 28;
  b.srandom(rng.range(1, 32'h7FFF_FFFF));
  tries = 0;
  do begin
    if (!b.randomize()) $fatal(1, "burst randomization failed");
    if (random_in_turn) b.code_pick = random_turn % codes.size();
    code = codes[b.code_pick];
    total = longint'(prof.preamble_len + HEADER_SYMBOLS) +
          longint'(code.codewords) * longint'(UW_SYMBOLS + code.payload_symbols());
    ok = b.esn0_centi_db >= random_esn0_low[b.code_pick] &&
          b.esn0_centi_db <= random_esn0_high[b.code_pick] &&
          longint'(b.rate_error_ppm < 0 ? -b.rate_error_ppm : b.rate_error_ppm) * total <=
          RandomDriftLimit;
    tries++;
  end while (!ok && tries < 500);
  if (!ok) $fatal(1, "no burst met the random test's limits in %0d draws", tries);
  random_turn++;
  b.arrival_half_symbols += 20;
  gen.build(b);
  return b;
endfunction

// Host memory readiness and response latency change every few thousand clocks
task automatic random_host(longint unsigned seed, longint unsigned stop_time);
  bdg_rng knobs;
  knobs = new(seed);
  while (iq_vif.time_now < stop_time) begin
    memory.aw_ready_pct  = knobs.range(30, 100);
    memory.w_ready_pct   = knobs.range(30, 100);
    memory.b_latency_min = knobs.range(1, 8);
    memory.b_latency_max = memory.b_latency_min + knobs.range(0, 60);
    repeat (knobs.range(2000, 30000)) @(posedge iq_vif.clk);
  end
endtask

task automatic test_random();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect x;
  bdg_tb_code code;
  longint unsigned s;
  longint unsigned n;
  int bursts;
  int guard;
  int picks[$];
  int index;
  int used[int];
  bit loaded[int];
  bit [31:0] data;

  reference_profile();
  random_table_fill();
  if (!$value$plusargs("bursts=%d", bursts)) bursts = 12;

  // Each entry at a header index of its own
  foreach (random_table[i]) begin
    do index = rng.range(0, 63); while (used.exists(index));
    used[index] = i;
    code = shipped_code(random_table[i].shipped, random_table[i].qpsk, random_table[i].codewords);
    codes.push_back(code);
    gen.add_code(code, index);
    random_esn0_low.push_back(random_table[i].esn0_low);
    random_esn0_high.push_back(random_table[i].esn0_high);
    $display("random: modcod %0d is %s %s C=%0d, Es/N0 %0d to %0d cB", index, code.name,
             code.qpsk ? "QPSK" : "BPSK", code.codewords, random_table[i].esn0_low,
             random_table[i].esn0_high);
  end

  iq.start(1000.0);
  iq.jitter_max = rng.range(0, 2);
  bus.max_delay = rng.range(0, 4);
  host.poll_clocks = rng.range(100, 800);

  // Windows touch one time in five, otherwise a guard of 32 to 400 symbols
  s = 40_000;
  for (int i = 0; i < bursts; i++) begin
    b.push_back(random_burst());
    n = window_clocks(b[i]);
    plan(b[i], s, n, 0, x);
    iq.add_burst(b[i]);
    predict(x);
    check_model(x);
    $display("%s", b[i].sprint());
    e.push_back(x);
    picks.push_back(b[i].code_pick);
    guard = (rng.range(1, 5) == 1) ? 0 : rng.range(32, 400);
    if (guard == 0 && i < bursts - 1) x.win_cut_any = 1;
    s += n + 64'(int'(real'(guard) * air.clocks_per_symbol()));
  end
  foreach (e[i]) sb.add(e[i]);

  setup_common();
  regs.write_profile(0, prof);
  foreach (random_table[i])
    if (!loaded.exists(random_table[i].shipped)) begin
      regs.write_code(codes[i]);
      loaded[random_table[i].shipped] = 1;
    end
  foreach (codes[i]) regs.write_modcod(0, gen.code_index[i], codes[i].entry());
  foreach (b[i])
    regs.write_entry(b[i].entry, b[i].win_start, b[i].win_length, b[i].predicted_freq,
                     b[i].predicted_rate, air.clocks_per_sample, 0);
  sb.check(iq_vif.time_now + 2000 < 40_000, $sformatf(
           "set-up ran to time %0d, past the first window", iq_vif.time_now));
  fork
    random_host(64'(seed) * 43 + 11, s + 400_000);
  join_none
  commit_schedule();
  enable();
  wait_records(bursts, s + 400_000 - iq_vif.time_now);

  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(bursts), "CNT_STATUS");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(sb.frames_seen), "CNT_FRAMES");
  expect_reg(REG_CNT_OPENED, 32'hFFFF_FFFF, 32'(bursts), "CNT_OPENED");
  expect_reg(REG_CNT_DETECTED, 32'hFFFF_FFFF, 32'(bursts), "CNT_DETECTED");
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'h0, "CNT_CRC_FAIL");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'h0, "CNT_PARITY_FAIL");
  expect_reg(REG_CNT_OVERRUN, 32'hFFFF_FFFF, 32'h0, "CNT_OVERRUN");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[IRQ_MISSED] && !data[IRQ_OVERRUN] && !data[IRQ_DMA_ERROR], $sformatf(
           "IRQ_STATUS %03h, expected no MISSED, OVERRUN or DMA_ERROR", data[9:0]));
  foreach (picks[i]) $display("random: burst %0d used table entry %0d", i, picks[i]);
endtask
