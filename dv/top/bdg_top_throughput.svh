// Sustained throughput at the top rate, included in the environment class

// Top rate: QPSK at 50 Msym/s from 200 Msps (R = 1, halfband), P = 1,024, L = 16, N = 128,
// W = 64. The sample grid per symbol is that of the reference profile, so the front-end
// levels and loop gains carry over.
function void throughput_profile();
  reference_profile();
  prof.symbol_rate = 50.0e6;
  prof.input_rate = 200.0e6;
  prof.preamble_len = 1024;
  prof.seg_len = 16;
  prof.fft_log2 = 7;
  prof.win_sym = 64;
  prof.agc_target = int'(1.6 * prof.output_noise_rms());
  prof.design_fir();
  air.preamble_len = prof.preamble_len;
  air.samples_per_symbol = prof.input_samples_per_symbol();
  air.clocks_per_sample = prof.clock_hz / prof.input_rate;
endfunction

// The burst of new_burst with a smaller symbol-rate error. The model tracks no timing, and
// over 21,760 symbols 5 ppm drifts 0.11 symbol, what 50 ppm gives over the short bursts.
function bdg_burst throughput_burst(int esn0_centi_db);
  bdg_burst b;
  b = new();
  b.code_count = codes.size();
  b.esn0_min_centi_db = esn0_centi_db;
  b.esn0_max_centi_db = esn0_centi_db;
  b.residual_max_milli_bin = 3000;
  b.rate_residual_max_ppm = 1000;
  b.rate_error_max_ppm = 5;
  b.doppler_max_hz = 200000;
  b.doppler_rate_max_hz_s = 2000000;
  b.arrival_max_half_symbols = 2 * prof.win_sym - 28;
  b.srandom(rng.range(1, 32'h7FFF_FFFF));
  if (!b.randomize()) $fatal(1, "burst randomization failed");
  b.arrival_half_symbols += 20;
  gen.build(b);
  return b;
endfunction

// Drain allowed from a burst's last symbol to its status record: a last codeword decoded at
// the cap (1,145 clocks per iteration and the 72-clock table scan of r45_k16384) plus
// 4,000 clocks for the group delay, the replay lag, the output unit and the DMA of the last
// frame and status records
function longint unsigned throughput_margin(int iter_cap);
  return 64'(iter_cap * 1145 + 68 + 4 + 4000);
endfunction

// Eight back-to-back two-codeword bursts of r45_k16384. Each window starts 256 symbols after
// the previous burst's last symbol. Every burst must decode with nothing dropped, and each
// status record must be written within the drain margin of its burst's last symbol.
task automatic test_throughput();
  bdg_burst b[$];
  bdg_expect e;
  longint unsigned s;
  longint unsigned n;
  longint unsigned first_start;
  longint unsigned margin;
  longint unsigned deadline;
  longint at;
  real last_symbol[$];
  real guard_clocks;
  int bursts;
  int gap;
  int value;
  int cap;

  // Write monitor state
  longint unsigned aw_queue[$];
  longint unsigned status_written[$];
  longint unsigned frame_written[$];
  longint unsigned valid_clocks;
  longint unsigned air_clocks;

  // Frame read-back
  bdg_frame_rec f;
  int iterations[$];
  int iter_sum;
  int iter_min;
  int iter_max;
  longint unsigned lag;
  longint unsigned lag_max;
  bit [31:0] data;

  throughput_profile();
  if (!$value$plusargs("bursts=%d", bursts)) bursts = 8;
  if (!$value$plusargs("esn0_centi_db=%d", value)) value = 700;
  cap = 25;
  codes.push_back(shipped_code(8, 1, 2));
  gen.add_code(codes[0], 5);

  iq.start(1000.0);
  iq.jitter_max = 1;
  memory.aw_ready_pct = 90;
  memory.w_ready_pct = 90;
  memory.b_latency_max = 8;
  frame_size = 65536;
  margin = throughput_margin(cap);
  guard_clocks = 256.0 * air.clocks_per_symbol();

  // Schedule and predictions first, on a fixed time line
  first_start = 40_000;
  s = first_start;
  for (int i = 0; i < bursts; i++) begin
    b.push_back(throughput_burst(value));
    n = window_clocks(b[i]);
    plan(b[i], s, n, 0, e);
    e.iter_cap = cap;
    iq.add_burst(b[i]);

    // Two short valid gaps in the payload, caught up at one sample per clock
    for (int g = 0; g < 2; g++) begin
      at = iq.first_sample_at(b[i].arrival_time +
                                real'(prof.preamble_len + HEADER_SYMBOLS + 2000 + 9000 * g) *
                                air.clocks_per_symbol());
      gap = rng.range(16, 128);
      iq.add_gap(at, gap);
    end
    predict(e);
    sb.add(e);
    $display("%s", b[i].sprint());
    check_model(e);
    last_symbol.push_back(b[i].arrival_time + real'(b[i].total_symbols()) * b[i].symbol_period);
    sb.check(s + n + 64'(prof.group_delay()) < 64'(longint'(last_symbol[i] + guard_clocks)),
             $sformatf("burst %0d: window ends at %0d, past the next window's start", i, s + n));
    s = 64'(longint'($ceil(last_symbol[i] + guard_clocks)));
  end
  $display("throughput: %0d bursts of %0d symbols, air from %0d to %.0f (%.0f clocks), margin %0d",
           bursts, b[0].total_symbols(), first_start, last_symbol[bursts-1],
           last_symbol[bursts-1] - real'(first_start), margin);

  setup_common();
  regs.write_profile(0, prof);
  load_code(codes[0], 0, 5);
  bus.write(REG_DEC_CTRL, {20'h0, 4'd12, 2'b00, 6'(cap)});
  foreach (b[i])
    regs.write_entry(b[i].entry, b[i].win_start, b[i].win_length, b[i].predicted_freq,
                     b[i].predicted_rate, air.clocks_per_sample, 0);
  sb.check(iq_vif.time_now + 2000 < first_start, $sformatf(
           "set-up ran to time %0d, past the first window at %0d", iq_vif.time_now, first_start));

  // Write monitor: the last beat of each status record, the first burst of each frame record
  // and the input valid duty over the air time
  valid_clocks = 0;
  air_clocks   = 0;
  fork
    forever begin
      @(posedge axi_vif.clk);
      if (iq_vif.time_now >= first_start && real'(iq_vif.time_now) < last_symbol[bursts-1]) begin
        air_clocks++;
        if (iq_vif.tvalid && iq_vif.tready) valid_clocks++;
      end
      if (axi_vif.awvalid && axi_vif.awready) aw_queue.push_back(64'(axi_vif.awaddr));
      if (axi_vif.wvalid && axi_vif.wready && axi_vif.wlast && aw_queue.size() > 0) begin
        if (aw_queue[0] >= status_base && aw_queue[0] < status_base + 64'(status_size))
          status_written.push_back(iq_vif.time_now);
        else if ((aw_queue[0] - frame_base) % 64'(frame_record_bytes(codes[0])) == 0)
          frame_written.push_back(iq_vif.time_now);
        void'(aw_queue.pop_front());
      end
    end
  join_none

  commit_schedule();
  enable();
  deadline = 64'(longint'(last_symbol[bursts-1])) + margin + 200_000;
  wait_records(bursts, deadline - iq_vif.time_now);

  // Counts, counters and interrupt bits
  sb.check(sb.frames_seen == 2 * bursts, $sformatf(
           "%0d frame records, expected %0d", sb.frames_seen, 2 * bursts));
  expect_reg(REG_CNT_OVERRUN, 32'hFFFF_FFFF, 32'd0, "CNT_OVERRUN");
  expect_reg(REG_CNT_MISSED, 32'hFFFF_FFFF, 32'd0, "CNT_MISSED");
  expect_reg(REG_CNT_OPENED, 32'hFFFF_FFFF, 32'(bursts), "CNT_OPENED");
  expect_reg(REG_CNT_DETECTED, 32'hFFFF_FFFF, 32'(bursts), "CNT_DETECTED");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(2 * bursts), "CNT_FRAMES");
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'(bursts), "CNT_STATUS");
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'd0, "CNT_CRC_FAIL");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'd0, "CNT_PARITY_FAIL");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[IRQ_OVERRUN] && !data[IRQ_MISSED] && !data[IRQ_WIN_CUT], $sformatf(
           "IRQ_STATUS %03h: overrun %0d missed %0d window cut %0d, expected none",
           data[9:0],
           data[IRQ_OVERRUN],
           data[IRQ_MISSED],
           data[IRQ_WIN_CUT]
           ));

  // Every frame decoded: the ring is large enough that all records are still in place
  iter_sum = 0;
  iter_min = cap + 1;
  iter_max = 0;
  for (int k = 0; k < sb.frames_seen; k++) begin
    f = host.parse_frame(k * frame_record_bytes(codes[0]));
    sb.check(f.crc_ok && f.parity_ok, $sformatf(
             "burst %0d frame %0d: CRC ok %0d parity ok %0d, expected both",
             f.burst_id,
             f.cw_index,
             f.crc_ok,
             f.parity_ok
             ));
    iterations.push_back(f.iterations);
    iter_sum += f.iterations;
    if (f.iterations < iter_min) iter_min = f.iterations;
    if (f.iterations > iter_max) iter_max = f.iterations;
  end
  if (iterations.size() > 0)
    $display(
        "throughput: decoder iterations min %0d mean %.2f max %0d (cap %0d) over %0d frames",
        iter_min,
        real'(iter_sum) / real'(iterations.size()),
        iter_max,
        cap,
        iterations.size()
    );

  // Drain of each burst and of the whole run
  sb.check(status_written.size() == bursts && frame_written.size() == 2 * bursts, $sformatf(
           "write monitor saw %0d status and %0d frame records, expected %0d and %0d",
           status_written.size(),
           frame_written.size(),
           bursts,
           2 * bursts
           ));
  lag_max = 0;
  foreach (status_written[i]) begin
    if (i >= bursts) break;
    lag = status_written[i] - 64'(longint'(last_symbol[i]));
    if (lag > lag_max) lag_max = lag;
    $display(
        "throughput: burst %0d last symbol at %.0f, status record written at %0d, %0d clocks later",
        i, last_symbol[i], status_written[i], lag);
    sb.check(real'(status_written[i]) <= last_symbol[i] + real'(margin), $sformatf(
             "burst %0d: status record %0d clocks after its last symbol, margin %0d", i, lag, margin
             ));
  end
  if (status_written.size() == bursts) begin
    $display(
        "throughput: last sample to last record %0d clocks (%.1f us), largest burst lag %0d",
        status_written[bursts-1] - 64'(longint'(last_symbol[bursts-1])),
        real'(status_written[bursts-1] - 64'(longint'(last_symbol[bursts-1]))) / prof.clock_hz * 1.0e6,
        lag_max);
    $display("throughput: run %0d clocks for %.0f clocks of air, margin %0d",
             status_written[bursts-1] - first_start, last_symbol[bursts-1] - real'(first_start),
             margin);
  end
  if (air_clocks > 0)
    $display(
        "throughput: input valid in %.1f%% of %0d clocks of air",
        100.0 * real'(valid_clocks) / real'(air_clocks),
        air_clocks
    );
endtask

function int frame_record_bytes(bdg_tb_code code);
  return ((32 + code.info_bits() / 8 + 15) / 16) * 16;
endfunction
