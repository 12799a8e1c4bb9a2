// Sustained throughput with every codeword at the iteration cap, included in the environment class

// Replace the payload of every codeword with random QPSK symbols. The word on the air is then
// no codeword, so the decoder runs to the cap while the preamble, header and unique words
// keep acquisition and the loops as clean as in top_throughput.
function void replace_payload(bdg_burst b);
  real rail;
  int  at;
  rail = 1.0 / $sqrt(2.0);
  at   = prof.preamble_len + HEADER_SYMBOLS;
  for (int c = 0; c < b.code.codewords; c++) begin
    at += UW_SYMBOLS;
    for (int k = 0; k < b.code.payload_symbols(); k++) begin
      b.sym_re[at+k] = rng.bit1() ? -rail : rail;
      b.sym_im[at+k] = rng.bit1() ? -rail : rail;
    end
    at += b.code.payload_symbols();
  end
endfunction

// CRC verdict on the model's decoded bits, derandomized as the output unit does
function bit model_crc_ok(bdg_tb_code code, bit randomized[]);
  bit scramble[];
  bit block[];
  bit [31:0] received;
  int k;
  k = code.info_bits();
  bdg_lfsr::bits(air.derand_poly, air.derand_seed, k, scramble);
  block = new[k];
  foreach (block[n]) block[n] = randomized[n] ^ scramble[n];
  for (int b = 0; b < 32; b++) received[b] = block[k-32+b];
  return bdg_crc32::of_bits(block, k - 32) == received;
endfunction

// The bursts of top_throughput with payloads that are no codeword. Every frame must come with
// parity and CRC failed after exactly the cap of iterations, with nothing dropped, and each
// status record within the drain margin of its burst's last symbol.
task automatic test_throughput_cap();
  bdg_burst b[$];
  bdg_expect e;
  bdg_expect planned[$];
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
  bdg_expect owner;
  int iter_sum;
  int iter_min;
  int iter_max;
  longint unsigned lag;
  longint unsigned lag_max;
  bit [31:0] data;

  throughput_profile();
  if (!$value$plusargs("bursts=%d", bursts)) bursts = 8;
  if (!$value$plusargs("esn0_centi_db=%d", value)) value = 900;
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

  // Schedule and predictions on a fixed time line
  first_start = 40_000;
  s = first_start;
  for (int i = 0; i < bursts; i++) begin
    b.push_back(throughput_burst(value));
    replace_payload(b[i]);
    n = window_clocks(b[i]);
    plan(b[i], s, n, 0, e);
    e.iter_cap = cap;
    iq.add_burst(b[i]);
    for (int g = 0; g < 2; g++) begin
      at = iq.first_sample_at(b[i].arrival_time +
                                real'(prof.preamble_len + HEADER_SYMBOLS + 2000 + 9000 * g) *
                                air.clocks_per_symbol());
      gap = rng.range(16, 128);
      iq.add_gap(at, gap);
    end
    predict(e);
    sb.add(e);
    planned.push_back(e);
    $display("%s", b[i].sprint());

    // The model must see every codeword fail at the cap, or the case is not the one wanted
    check_model(e, 0);
    foreach (e.model_parity_ok[c])
    sb.check(!e.model_parity_ok[c] && e.model_iterations[c] == cap && !e.model_crc_ok[c], $sformatf(
             "model: burst %0d codeword %0d parity %0d CRC %0d after %0d iterations, expected a failed decode at the cap",
             i,
             c,
             e.model_parity_ok[c],
             e.model_crc_ok[c],
             e.model_iterations[c]
             ));
    last_symbol.push_back(b[i].arrival_time + real'(b[i].total_symbols()) * b[i].symbol_period);
    sb.check(s + n + 64'(prof.group_delay()) < 64'(longint'(last_symbol[i] + guard_clocks)),
             $sformatf("burst %0d: window ends at %0d, past the next window's start", i, s + n));
    s = 64'(longint'($ceil(last_symbol[i] + guard_clocks)));
  end
  $display(
      "throughput cap: %0d bursts of %0d symbols, air from %0d to %.0f (%.0f clocks), margin %0d",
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

  // Write monitor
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
  expect_reg(REG_CNT_CRC_FAIL, 32'hFFFF_FFFF, 32'(2 * bursts), "CNT_CRC_FAIL");
  expect_reg(REG_CNT_PARITY_FAIL, 32'hFFFF_FFFF, 32'(2 * bursts), "CNT_PARITY_FAIL");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[IRQ_OVERRUN] && !data[IRQ_MISSED] && !data[IRQ_WIN_CUT], $sformatf(
           "IRQ_STATUS %03h: overrun %0d missed %0d window cut %0d, expected none",
           data[9:0],
           data[IRQ_OVERRUN],
           data[IRQ_MISSED],
           data[IRQ_WIN_CUT]
           ));

  // Flags and iterations of every frame against the model. A failed decode stops at the cap
  // by the stopping rule, so here the model's iteration count is exact.
  iter_sum = 0;
  iter_min = cap + 1;
  iter_max = 0;
  for (int k = 0; k < sb.frames_seen; k++) begin
    f = host.parse_frame(k * frame_record_bytes(codes[0]));
    if (k / 2 >= planned.size()) break;
    owner = planned[k/2];
    sb.check(f.burst_id == owner.burst_id && f.cw_index == k % 2, $sformatf(
             "frame record %0d is burst %0d codeword %0d, expected burst %0d codeword %0d",
             k,
             f.burst_id,
             f.cw_index,
             owner.burst_id,
             k % 2
             ));
    sb.check(
        f.parity_ok == owner.model_parity_ok[k%2] && f.crc_ok == owner.model_crc_ok[k%2] &&
              f.iterations == owner.model_iterations[k%2],
        $sformatf(
        "burst %0d frame %0d: parity ok %0d CRC ok %0d after %0d iterations, model %0d %0d after %0d",
        f.burst_id,
        f.cw_index,
        f.parity_ok,
        f.crc_ok,
        f.iterations,
        owner.model_parity_ok[k%2],
        owner.model_crc_ok[k%2],
        owner.model_iterations[k%2]
        ));
    iter_sum += f.iterations;
    if (f.iterations < iter_min) iter_min = f.iterations;
    if (f.iterations > iter_max) iter_max = f.iterations;
  end
  if (sb.frames_seen > 0)
    $display(
        "throughput cap: decoder iterations min %0d mean %.2f max %0d (cap %0d) over %0d frames",
        iter_min,
        real'(iter_sum) / real'(sb.frames_seen),
        iter_max,
        cap,
        sb.frames_seen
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
        "throughput cap: burst %0d last symbol at %.0f, status record written at %0d, %0d clocks later",
        i, last_symbol[i], status_written[i], lag);
    sb.check(real'(status_written[i]) <= last_symbol[i] + real'(margin), $sformatf(
             "burst %0d: status record %0d clocks after its last symbol, margin %0d", i, lag, margin
             ));
  end
  if (status_written.size() == bursts) begin
    $display(
        "throughput cap: last sample to last record %0d clocks (%.1f us), largest burst lag %0d",
        status_written[bursts-1] - 64'(longint'(last_symbol[bursts-1])),
        real'(status_written[bursts-1] - 64'(longint'(last_symbol[bursts-1]))) / prof.clock_hz * 1.0e6,
        lag_max);
    $display("throughput cap: run %0d clocks for %.0f clocks of air, margin %0d",
             status_written[bursts-1] - first_start, last_symbol[bursts-1] - real'(first_start),
             margin);
  end
  if (air_clocks > 0)
    $display(
        "throughput cap: input valid in %.1f%% of %0d clocks of air",
        100.0 * real'(valid_clocks) / real'(air_clocks),
        air_clocks
    );
endtask
