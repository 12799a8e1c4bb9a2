// Resets under traffic and accesses right after them, included in the environment class

// One register access pair driven clock by clock. Clocks are time counter values, -1 when
// the event did not happen.
typedef struct {
  longint aw_clock;
  longint w_clock;
  longint b_clock;
  bit [1:0] bresp;
  longint ar_clock;
  longint r_clock;
  bit [1:0] rresp;
  bit [31:0] rdata;
} raw_result_t;

// Presents a write and a read in the clock that follows the current edge, with BREADY and
// RREADY high, and waits for both responses. The caller holds the register master's lock.
task automatic raw_access(input bit do_write, input bit [15:0] waddr, input bit [31:0] wdata,
                          input bit do_read, input bit [15:0] raddr, output raw_result_t r,
                          input int limit = 4000);
  bit aw_done;
  bit w_done;
  bit b_done;
  bit ar_done;
  bit r_done;
  int waited;
  longint now;
  r = '{aw_clock: -1, w_clock: -1, b_clock: -1, ar_clock: -1, r_clock: -1, default: 0};
  axil_vif.bready <= 1'b1;
  axil_vif.rready <= 1'b1;
  if (do_write) begin
    axil_vif.awvalid <= 1'b1;
    axil_vif.awaddr  <= waddr;
    axil_vif.wvalid  <= 1'b1;
    axil_vif.wdata   <= wdata;
    axil_vif.wstrb   <= 4'hF;
  end
  if (do_read) begin
    axil_vif.arvalid <= 1'b1;
    axil_vif.araddr  <= raddr;
  end
  aw_done = !do_write;
  w_done  = !do_write;
  b_done  = !do_write;
  ar_done = !do_read;
  r_done  = !do_read;
  waited  = 0;
  while (!(b_done && r_done) && waited < limit) begin
    @(posedge axil_vif.clk);
    waited++;
    now = longint'(iq_vif.time_now);
    if (!aw_done && axil_vif.awvalid && axil_vif.awready) begin
      aw_done = 1;
      r.aw_clock = now;
      axil_vif.awvalid <= 1'b0;
    end
    if (!w_done && axil_vif.wvalid && axil_vif.wready) begin
      w_done = 1;
      r.w_clock = now;
      axil_vif.wvalid <= 1'b0;
    end
    if (!ar_done && axil_vif.arvalid && axil_vif.arready) begin
      ar_done = 1;
      r.ar_clock = now;
      axil_vif.arvalid <= 1'b0;
    end
    if (!b_done && axil_vif.bvalid) begin
      b_done = 1;
      r.b_clock = now;
      r.bresp = axil_vif.bresp;
    end
    if (!r_done && axil_vif.rvalid) begin
      r_done = 1;
      r.r_clock = now;
      r.rresp = axil_vif.rresp;
      r.rdata = axil_vif.rdata;
    end
    if (b_done) axil_vif.bready <= 1'b0;
    if (r_done) axil_vif.rready <= 1'b0;
  end
  sb.check(
      b_done && r_done, $sformatf(
      "register access (write %04h, read %04h) unanswered after %0d clocks", waddr, raddr, limit));
  bus.idle();
endtask

// Code table word as the register reads it
function bit [31:0] code_word(bdg_tb_code code, int e);
  bdg_circ_t word;
  word = code.circ_word(e);
  return {word.layer_end, 9'h0, word.col, 2'h0, word.shift_div, 4'h0, word.shift_mod};
endfunction

// Time of a burst's last symbol at the input port, less a margin
function longint unsigned burst_end(bdg_burst b, int margin);
  return longint'(b.arrival_time + real'(b.total_symbols()) * b.symbol_period) - longint'(margin);
endfunction

// Bursts 0 to count - 1 with a guard of the given symbols between windows
task automatic plan_row(int count, int guard_symbols, longint unsigned first_start,
                        ref bdg_burst b[$], ref bdg_expect e[$], output longint unsigned s);
  bdg_expect x;
  longint unsigned n;
  s = first_start;
  for (int i = 0; i < count; i++) begin
    b.push_back(new_burst(600, 1));
    n = window_clocks(b[$]);
    plan(b[$], s, n, 0, x);
    iq.add_burst(b[$]);
    predict(x);
    check_model(x);
    e.push_back(x);
    s += n + 64'(int'(real'(guard_symbols) * air.clocks_per_symbol()));
  end
endtask

task automatic wait_until(longint unsigned t);
  while (iq_vif.time_now < t) bus.wait_clocks(1);
endtask

task automatic poll_until(longint unsigned t);
  while (iq_vif.time_now + 600 < t) begin
    bus.wait_clocks(host.poll_clocks);
    host.poll();
  end
  wait_until(t);
endtask

// Holds B responses from the given time, so the DMA has bursts outstanding, and checks that
// one is outstanding at the second
task automatic hold_outstanding(longint unsigned from, longint unsigned by);
  poll_until(from);
  memory.hold_b = 1;
  poll_until(by);
  sb.check(
      memory.outstanding > 0, $sformatf(
      "no DMA burst outstanding at time %0d, the reset would not be under traffic", iq_vif.time_now
      ));
endtask

// Counters and interrupt bits that rst_n clears, read right after it
task automatic check_reset_values();
  bit [31:0] data;
  bit [15:0] counters[9] = '{
      REG_CNT_OPENED,
      REG_CNT_MISSED,
      REG_CNT_DETECTED,
      REG_CNT_FRAMES,
      REG_CNT_CRC_FAIL,
      REG_CNT_PARITY_FAIL,
      REG_CNT_OVERRUN,
      REG_CNT_DROPPED,
      REG_CNT_STATUS
  };
  expect_reg(REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL after rst_n");
  expect_reg(REG_STATUS, 32'hFFFF_FFFF, 32'h0, "STATUS after rst_n");

  // Bit 7 is left out: the interrupt table sets it whenever the receive path leaves reset,
  // and control sets it for the CTRL.rx_reset sequence only
  expect_reg(REG_IRQ_STATUS, 32'h37F, 32'h0, "IRQ_STATUS after rst_n");
  expect_reg(REG_SCHED_PROD, 32'hFFFF_FFFF, 32'h0, "SCHED_PROD after rst_n");
  expect_reg(REG_SCHED_CONS, 32'hFFFF_FFFF, 32'h0, "SCHED_CONS after rst_n");
  expect_reg(REG_PAGE0_INFLIGHT, 32'hFFFF, 32'h0, "PAGE0_INFLIGHT after rst_n");
  expect_reg(REG_PAGE1_INFLIGHT, 32'hFFFF, 32'h0, "PAGE1_INFLIGHT after rst_n");
  expect_reg(REG_FR_HEAD, 32'hFFFF_FFFF, 32'h0, "FR_HEAD after rst_n");
  expect_reg(REG_ST_HEAD, 32'hFFFF_FFFF, 32'h0, "ST_HEAD after rst_n");
  expect_reg(REG_FR_SIZE, 32'hFFFF_FFFF, 32'h0, "FR_SIZE after rst_n");
  expect_reg(REG_FR_BASE_LO, 32'hFFFF_FFFF, 32'h0, "FR_BASE_LO after rst_n");
  expect_reg(REG_DMA_ERR, 32'hFFFF_FFFF, 32'h0, "DMA_ERR after rst_n");
  expect_reg(REG_PPS_CTRL, 32'hFFFF_FFFF, 32'h0, "PPS_CTRL after rst_n");
  expect_reg(REG_DEC_CTRL, 32'hFFFF_FFFF, 32'h0000_0C19, "DEC_CTRL after rst_n");
  expect_reg(REG_PROF_BASE + 16'(PROF_FE_CIC), 32'hFFFF_FFFF, 32'h0,
             "profile 0 FE_CIC after rst_n");
  expect_reg(REG_MODCOD_BASE + 16'(MODCOD_STRIDE * 5), 32'h1, 32'h0,
             "modcod page 0 entry 5 valid after rst_n");
  foreach (counters[i])
    expect_reg(counters[i], 32'hFFFF_FFFF, 32'h0, $sformatf("counter %04h after rst_n", counters[i]
               ));
  bus.read(REG_TIME_HI, data);
  bus.read(REG_TIME_LO, data);
  sb.check(data < 32'd5000 && longint'(data) <= longint'(iq_vif.time_now), $sformatf(
           "TIME_LO %0d after rst_n, the counter restarted %0d clocks ago", data, iq_vif.time_now));
endtask

// rst_n while one window is open, the records of the burst before it are in the DMA with
// responses outstanding and a register write and read are waiting for BREADY and RREADY.
// In the first clock after it a register write, a read and a sample are presented, and
// the block is then programmed again and must decode new bursts exactly.
task automatic test_rst_mid_traffic();
  bdg_burst b[$];
  bdg_expect e[$];
  longint unsigned s;
  longint unsigned group;
  raw_result_t r;
  int hold_clocks;
  int refused;
  int first_samples;
  int waited;
  bit [31:0] data;
  bit ready_seen[3];
  bit bready_first;

  directed_setup();
  memory.aw_ready_pct = 70;
  memory.w_ready_pct = 80;
  memory.b_latency_min = 100;
  memory.b_latency_max = 800;
  group = 64'(prof.group_delay());
  plan_row(3, 64, 40_000, b, e, s);
  foreach (e[i]) sb.add(e[i]);
  directed_program(b);
  commit_schedule();
  enable();
  hold_outstanding(burst_end(b[1], 1000), b[2].win_start + group + 6000);
  sb.check(sb.status_seen >= 1, $sformatf(
           "%0d status records before the reset, expected the first burst's", sb.status_seen));

  // A write and a read answered but not taken
  bus.lock.get(1);
  axil_vif.bready  <= 1'b0;
  axil_vif.rready  <= 1'b0;
  axil_vif.awvalid <= 1'b1;
  axil_vif.awaddr  <= REG_IRQ_ENABLE;
  axil_vif.wvalid  <= 1'b1;
  axil_vif.wdata   <= 32'h3FF;
  axil_vif.wstrb   <= 4'hF;
  axil_vif.arvalid <= 1'b1;
  axil_vif.araddr  <= REG_ID;
  waited = 0;
  do begin
    @(posedge axil_vif.clk);
    waited++;
    if (axil_vif.awvalid && axil_vif.awready) axil_vif.awvalid <= 1'b0;
    if (axil_vif.wvalid && axil_vif.wready) axil_vif.wvalid <= 1'b0;
    if (axil_vif.arvalid && axil_vif.arready) axil_vif.arvalid <= 1'b0;
  end while (!(axil_vif.bvalid && axil_vif.rvalid) && waited < 100);
  sb.check(axil_vif.bvalid && axil_vif.rvalid,
           "register write and read not both answered before the reset");
  sb.check(
      iq_vif.rx_rst_n_model && memory.outstanding > 0 && b[2].win_start + group +
                 b[2].win_length > iq_vif.time_now,
      "reset not under traffic: no outstanding DMA burst or the last window closed");
  $display("rst_n at time %0d with %0d DMA bursts outstanding", iq_vif.time_now,
           memory.outstanding);

  // Reset
  iq_vif.rst_n <= 1'b0;
  bus.idle();
  memory.in_reset = 1;
  iq.running = 0;
  hold_clocks = rng.range(2, 20);
  repeat (hold_clocks) @(posedge axil_vif.clk);

  // First clock out of reset: a write, a read and a sample. The receive path leaves reset one
  // clock later, so the sample of this clock is refused and the next two are taken.
  refused = iq.samples_refused;
  first_samples = iq_vif.first_cycle_samples;
  iq_vif.rst_n <= 1'b1;
  memory.in_reset = 0;
  memory.hold_b = 0;
  iq.manual = 1;
  fork
    begin
      for (int k = 0; k < 3; k++) begin
        iq_vif.tvalid <= 1'b1;
        iq_vif.tdata  <= {16'(100 * k), 16'(-100 * k)};
        @(posedge iq_vif.clk);
        ready_seen[k] = iq_vif.tready;
        if (k == 0) bready_first = axi_vif.bready;
      end
      iq_vif.tvalid <= 1'b0;
      iq.manual = 0;
    end
  join_none
  raw_access(1, REG_IRQ_ENABLE, 32'h155, 1, REG_SCHED_PROD, r);
  bus.lock.put(1);
  sb.check(r.aw_clock == 0 && r.w_clock == 0 && r.ar_clock == 0, $sformatf(
           "first clock after rst_n: AW taken in clock %0d, W in %0d, AR in %0d, expected 0",
           r.aw_clock,
           r.w_clock,
           r.ar_clock
           ));
  sb.check(
      r.bresp == AXI_RESP_OKAY && r.rresp == AXI_RESP_OKAY && r.rdata == 0, $sformatf(
      "first clock after rst_n: BRESP %0d, RRESP %0d, SCHED_PROD %08h", r.bresp, r.rresp, r.rdata));
  bus.wait_clocks(4);
  sb.check(ready_seen[0] == 0 && ready_seen[1] == 1 && ready_seen[2] == 1, $sformatf(
           "s_axis_iq_tready %0d %0d %0d in the three clocks after rst_n, expected 0 1 1",
           ready_seen[0],
           ready_seen[1],
           ready_seen[2]
           ));
  sb.check(bready_first, "m_axi_bready low in the first clock after rst_n");
  sb.check(iq_vif.first_cycle_samples == first_samples + 1, $sformatf(
           "%0d samples taken in the first clock out of the receive reset, expected 1",
           iq_vif.first_cycle_samples - first_samples
           ));
  sb.check(iq.samples_refused - refused == 1, $sformatf(
           "%0d samples refused after rst_n, expected the one of its first clock",
           iq.samples_refused - refused
           ));
  iq.samples_refused = 0;
  expect_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h155, "IRQ_ENABLE written in the first clock");
  bus.write(REG_IRQ_ENABLE, 32'h0);
  check_reset_values();

  // Start again: records in flight are gone, ids and sequences restart at 0
  sb.power_reset();
  host.reset();
  memory.b_latency_min = 1;
  memory.b_latency_max = 12;
  burst_count = 0;
  slot_count = 0;
  iq.restart(1000.0);
  b.delete();
  e.delete();
  plan_row(2, 256, 40_000, b, e, s);
  foreach (e[i]) sb.add(e[i]);
  directed_program(b);
  commit_schedule();
  enable();
  wait_records(2, s + 400_000 - iq_vif.time_now);
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'd2, "CNT_STATUS");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(sb.frames_seen), "CNT_FRAMES");
  expect_reg(REG_CNT_OPENED, 32'hFFFF_FFFF, 32'd2, "CNT_OPENED");
  expect_reg(REG_CNT_DETECTED, 32'hFFFF_FFFF, 32'd2, "CNT_DETECTED");
  expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'd0, "CNT_DROPPED");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[IRQ_WIN_CUT] && !data[IRQ_MISSED] && !data[IRQ_DMA_ERROR], $sformatf(
           "IRQ_STATUS %03h after the bursts that follow rst_n", data[9:0]));
endtask

// CTRL.rx_reset while the third window is open, the second burst's records are in the DMA
// with responses held, and a code table read is issued with the write. The fourth entry
// starts inside the third window, so a window the reset failed to forget would be cut.
task automatic test_rx_reset_mid_traffic();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect x;
  bdg_expect lost[$];
  longint unsigned s;
  longint unsigned n;
  longint unsigned group;
  longint unsigned reset_at;
  longint edge_e;
  raw_result_t r;
  raw_result_t r2;
  int refused;
  int first_samples;
  bit [31:0] data;
  bit [31:0] expected_word;

  directed_setup();
  memory.aw_ready_pct = 70;
  memory.w_ready_pct = 80;
  memory.b_latency_min = 100;
  memory.b_latency_max = 800;
  group = 64'(prof.group_delay());
  plan_row(3, 64, 40_000, b, e, s);
  reset_at = b[2].win_start + group + 6000;

  // The fourth burst takes id 0; its window starts 200 clocks before the third one closes
  burst_count = 0;
  b.push_back(new_burst(600, 1));
  n = window_clocks(b[3]);
  plan(b[3], b[2].win_start + b[2].win_length - 200, n, 0, x);
  iq.add_burst(b[3]);
  predict(x);
  check_model(x);

  // An input valid gap ending at the planned reset, so samples come every clock through it
  iq.add_gap(iq.first_sample_at(real'(reset_at) - 150.0), 150);
  for (int i = 0; i < 2; i++) sb.add(e[i]);
  directed_program(b);
  commit_schedule();
  enable();
  hold_outstanding(burst_end(b[1], 1000), reset_at - 2);
  bus.read(REG_STATUS, data);
  sb.check(data[0] && data[20:16] == 1, $sformatf(
           "STATUS %08h before the reset, expected an open window and one entry pending", data));

  // Reset with a code table read in flight. The read answers OKAY with the word, or SLVERR
  // with 0 if the decoder had not answered when the reset began.
  refused = iq.samples_refused;
  first_samples = iq_vif.first_cycle_samples;
  bus.lock.get(1);
  expected_word = code_word(codes[0], 3);
  raw_access(1, REG_CTRL, 32'h0000_0103, 1, REG_CODE_BASE + 16'(4 * (codes[0].code_base + 3)), r);
  edge_e = r.b_clock;
  memory.hold_b = 0;
  $display("receive reset: clock e at time %0d, code table read answered %0d in clock e + %0d",
           edge_e, r.rresp, r.r_clock - edge_e);
  lost.push_back(e[2]);
  sb.check(r.bresp == AXI_RESP_OKAY, "CTRL write with rx_reset not answered OKAY");
  sb.check(
      (r.rresp == AXI_RESP_OKAY && r.rdata == expected_word) ||
                 (r.rresp == AXI_RESP_SLVERR && r.rdata == 0 && r.r_clock >= edge_e + 1),
      $sformatf(
      "code table read across the reset start: response %0d data %08h in clock e + %0d, expected OKAY %08h, or SLVERR 0 from e+1",
      r.rresp,
      r.rdata,
      r.r_clock - edge_e,
      expected_word
      ));

  // The register port works in the reset, CTRL.rx_reset reads 1 up to e + 16
  raw_access(0, 16'h0, 32'h0, 1, REG_CTRL, r2);
  if (r2.r_clock - 1 <= edge_e + RX_RESET_CYCLES)
    sb.check(r2.rdata[8] == 1'b1, $sformatf(
             "CTRL %08h in clock e + %0d, expected rx_reset set", r2.rdata, r2.r_clock - 1 - edge_e
             ));

  // Code table accesses issued in the reset wait for its end and then go through
  raw_access(1, REG_CODE_BASE + 16'(4 * (codes[0].code_base + 4)), code_word(codes[0], 4), 1,
             REG_CODE_BASE + 16'(4 * (codes[0].code_base + 5)), r2);
  $display(
      "code table write taken in clock e + %0d answered in e + %0d, read taken in e + %0d answered in e + %0d",
      r2.aw_clock - edge_e, r2.b_clock - edge_e, r2.ar_clock - edge_e, r2.r_clock - edge_e);
  sb.check(r2.bresp == AXI_RESP_OKAY && r2.rresp == AXI_RESP_OKAY && r2.rdata == code_word(
           codes[0], 5), $sformatf(
           "code table write and read in the reset: BRESP %0d, RRESP %0d, data %08h, expected %08h",
           r2.bresp,
           r2.rresp,
           r2.rdata,
           code_word(
               codes[0], 5
           )
           ));
  if (r2.aw_clock <= edge_e + RX_RESET_CYCLES && r2.w_clock <= edge_e + RX_RESET_CYCLES)
    sb.check(r2.b_clock > edge_e + RX_RESET_CYCLES && r2.b_clock <= edge_e + RX_RESET_CYCLES + 10,
             $sformatf(
             "code table write issued in the reset answered in clock e + %0d, expected e+17 to e+26",
             r2.b_clock - edge_e
             ));
  if (r2.ar_clock <= edge_e + RX_RESET_CYCLES)
    sb.check(r2.r_clock > edge_e + RX_RESET_CYCLES && r2.r_clock <= edge_e + RX_RESET_CYCLES + 10,
             $sformatf(
             "code table read issued in the reset answered in clock e + %0d, expected e+17 to e+26",
             r2.r_clock - edge_e
             ));
  bus.lock.put(1);
  expect_reg(REG_STATUS, 32'h0000_0100, 32'h0, "STATUS.rx_reset after the reset");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(data[IRQ_RX_RESET_DONE], "IRQ_STATUS.RX_RESET_DONE not set after the receive reset");

  // A sample is taken in the first clock out of the reset
  sb.check(iq_vif.first_cycle_samples == first_samples + 1, $sformatf(
           "%0d samples taken in the first clock after the receive reset, expected 1",
           iq_vif.first_cycle_samples - first_samples
           ));

  // Records made before the reset come out with the sequence numbers of before. A burst
  // whose status record had not reached the DMA when the reset began is dropped.
  poll_until(longint'(edge_e) + 20_000);
  while (sb.expected.size() > 0) lost.push_front(sb.expected.pop_back());
  $display("receive reset: %0d bursts dropped, %0d status records before it", lost.size(),
           sb.status_seen);
  sb.receive_reset(lost);
  sb.add(x);
  sb.check(iq.samples_refused - refused <= RX_RESET_CYCLES, $sformatf(
           "%0d input samples refused around the receive reset", iq.samples_refused - refused));
  iq.samples_refused = refused;
  wait_records(sb.status_seen + 1, b[3].win_start + n + 400_000 - iq_vif.time_now);
  expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'(lost.size()), "CNT_DROPPED");
  expect_reg(REG_SCHED_CONS, 32'h1F, 32'd4, "SCHED_CONS");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(!data[IRQ_WIN_CUT], "IRQ_STATUS.WIN_CUT set: the window open at the reset was cut");
endtask

// CTRL.dma_reset with no error, written as soon as the second burst's first record is
// outstanding with its response held, so the rest of that burst's records reach the DMA
// while the reset waits. No AW may be issued for them until the reset is over, and every
// record must then reach its ring exactly once.
task automatic test_dma_reset_mid_traffic();
  bdg_burst b[$];
  bdg_expect e[$];
  longint unsigned s;
  longint unsigned deadline;
  longint unsigned start_cycle;
  longint unsigned last_running;
  raw_result_t r;
  int polls;
  int early;
  int later;
  int issued;
  bit [31:0] data;
  bit running;

  directed_setup();
  memory.aw_ready_pct  = 70;
  memory.w_ready_pct   = 80;
  memory.b_latency_min = 50;
  memory.b_latency_max = 600;
  plan_row(3, 64, 40_000, b, e, s);
  foreach (e[i]) sb.add(e[i]);
  directed_program(b);
  commit_schedule();
  enable();
  poll_until(burst_end(b[1], 1000));
  memory.hold_b = 1;
  deadline = burst_end(b[1], 0) + 20_000;
  while (memory.outstanding == 0 && iq_vif.time_now < deadline) @(posedge iq_vif.clk);
  sb.check(memory.outstanding > 0, "no record of the second burst issued before the deadline");

  bus.lock.get(1);
  raw_access(1, REG_CTRL, 32'h0000_0203, 0, 16'h0, r);
  bus.lock.put(1);
  start_cycle = memory.cycle;
  issued = memory.aw_first_cycle.size();
  sb.check(r.bresp == AXI_RESP_OKAY, "CTRL write with dma_reset not answered OKAY");

  // With responses held the reset waits; W beats of issued bursts still go out
  for (polls = 0; polls < 300; polls++) begin
    bus.read(REG_CTRL, data);
    sb.check(data[9], $sformatf("CTRL.dma_reset clear with %0d responses held", memory.outstanding
             ));
    bus.wait_clocks(10);
  end
  bus.read(REG_STATUS, data);
  $display("DMA reset: STATUS %08h, %0d bursts outstanding, %0d AWs before the reset", data,
           memory.outstanding, issued);
  sb.check(data[9], $sformatf("STATUS %08h during the DMA reset, expected dma_reset", data));
  sb.check(memory.aw_queue.size() == 0, $sformatf(
           "%0d issued bursts still wait for W beats in the DMA reset", memory.aw_queue.size()));

  // Release; the reset ends after the last response
  issued = memory.aw_first_cycle.size();
  memory.hold_b = 0;
  running = 1;
  last_running = memory.cycle;
  polls = 0;
  while (running && polls < 1000) begin
    bus.read(REG_CTRL, data);
    running = data[9];
    if (running) last_running = memory.cycle;
    polls++;
  end
  sb.check(!running, "CTRL.dma_reset still set 1,000 reads after the responses were released");

  // An AW first presented more than two clocks after clock e, while the reset still ran, is
  // an error. The two clocks allow for the request's register and the sampling order.
  early = 0;
  foreach (memory.aw_first_cycle[i])
    if (memory.aw_first_cycle[i] > start_cycle + 2 && memory.aw_first_cycle[i] + 2 < last_running)
      early++;
  sb.check(early == 0, $sformatf("%0d AWs issued while the DMA reset was running", early));
  bus.read(REG_IRQ_STATUS, data);
  sb.check(
      data[IRQ_DMA_RESET_DONE] && !data[IRQ_DMA_ERROR], $sformatf(
      "IRQ_STATUS %03h after the DMA reset, expected DMA_RESET_DONE without DMA_ERROR", data[9:0]));
  expect_reg(REG_DMA_ERR, 32'h100, 32'h0, "DMA_ERR halted after the DMA reset");

  wait_records(3, s + 400_000 - iq_vif.time_now);
  later = 0;
  foreach (memory.aw_first_cycle[i]) if (memory.aw_first_cycle[i] > last_running) later++;
  $display("DMA reset: %0d AWs issued after it", later);
  sb.check(memory.aw_first_cycle.size() > issued, "no AW after the DMA reset");
  expect_reg(REG_CNT_STATUS, 32'hFFFF_FFFF, 32'd3, "CNT_STATUS");
  expect_reg(REG_CNT_FRAMES, 32'hFFFF_FFFF, 32'(sb.frames_seen), "CNT_FRAMES");
  expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'd0, "CNT_DROPPED");
endtask

// CTRL.rx_reset while the decoder works on the second burst's first codeword and a code
// table read waits for it. The read was not taken, so it must wait through the reset and
// answer OKAY. The third entry is still pending at the reset and becomes burst 0.
task automatic test_rx_reset_decoding();
  bdg_burst b[$];
  bdg_expect e[$];
  bdg_expect x;
  bdg_expect lost[$];
  longint unsigned s;
  longint unsigned n;
  longint unsigned probe_from;
  longint unsigned probe_to;
  longint edge_e;
  longint asked;
  raw_result_t r;
  int probes;
  int waited;
  bit busy;
  bit [15:0] addr;
  bit [31:0] word;
  bit [31:0] data;

  directed_setup();
  memory.aw_ready_pct  = 70;
  memory.w_ready_pct   = 80;
  memory.b_latency_max = 12;
  plan_row(2, 64, 40_000, b, e, s);
  burst_count = 0;
  b.push_back(new_burst(600, 1));
  n = window_clocks(b[2]);
  plan(b[2], s, n, 0, x);
  iq.add_burst(b[2]);
  predict(x);
  check_model(x);
  sb.add(e[0]);
  directed_program(b);
  commit_schedule();
  enable();

  // Probe from the end of the first codeword's symbols until a read is held back
  probe_from = longint'(b[1].arrival_time + real'(prof.preamble_len + HEADER_SYMBOLS + UW_SYMBOLS +
                                                    b[1].code.payload_symbols()) *
                          b[1].symbol_period);
  probe_to = burst_end(b[1], 0);
  poll_until(probe_from - 200);
  sb.check(sb.status_seen == 1, $sformatf(
           "%0d status records before the probes, expected the first burst's", sb.status_seen));
  bus.lock.get(1);
  busy   = 0;
  probes = 0;
  addr   = REG_CODE_BASE + 16'(4 * (codes[0].code_base + 7));
  word   = code_word(codes[0], 7);
  axil_vif.rready <= 1'b1;
  while (!busy && iq_vif.time_now < probe_to) begin
    axil_vif.arvalid <= 1'b1;
    axil_vif.araddr  <= addr;
    do @(posedge axil_vif.clk); while (!axil_vif.arready);
    axil_vif.arvalid <= 1'b0;
    asked = longint'(iq_vif.time_now);
    probes++;
    waited = 0;
    while (!axil_vif.rvalid && waited < 8) begin
      @(posedge axil_vif.clk);
      waited++;
    end
    if (axil_vif.rvalid)
      sb.check(axil_vif.rresp == AXI_RESP_OKAY && axil_vif.rdata == word, $sformatf(
               "code table probe: response %0d data %08h, expected OKAY %08h",
               axil_vif.rresp,
               axil_vif.rdata,
               word
               ));
    else busy = 1;
  end
  sb.check(busy, $sformatf(
           "%0d code table reads all answered within 8 clocks: the decoder was never busy", probes
           ));

  // Reset with the read waiting, and wait for both
  raw_access(1, REG_CTRL, 32'h0000_0103, 0, 16'h0, r);
  edge_e = r.b_clock;
  axil_vif.rready <= 1'b1;
  waited = 0;
  do begin
    @(posedge axil_vif.clk);
    waited++;
  end while (!(axil_vif.rvalid && axil_vif.rready) && waited < 1000);
  $display(
      "receive reset at clock %0d: code table read taken in clock e - %0d answered %0d in clock e + %0d",
      edge_e, edge_e - asked, axil_vif.rresp, longint'(iq_vif.time_now) - edge_e);
  sb.check(
      axil_vif.rvalid && axil_vif.rresp == AXI_RESP_OKAY && axil_vif.rdata == word &&
                 longint'(iq_vif.time_now) > edge_e + RX_RESET_CYCLES,
      $sformatf(
      "code table read waiting at the reset: response %0d data %08h in clock e + %0d, expected OKAY %08h after e + 16",
      axil_vif.rresp,
      axil_vif.rdata,
      longint'(iq_vif.time_now) - edge_e,
      word
      ));
  axil_vif.rready <= 1'b0;
  bus.idle();
  bus.lock.put(1);

  lost.push_back(e[1]);
  sb.receive_reset(lost);
  sb.add(x);
  wait_records(2, b[2].win_start + n + 400_000 - iq_vif.time_now);
  sb.check(iq.samples_refused <= RX_RESET_CYCLES, $sformatf(
           "%0d input samples refused around the receive reset", iq.samples_refused));
  iq.samples_refused = 0;
  $display("receive reset: %0d frame records of the dropped burst reached the host",
           sb.dropped_frames_seen);
  expect_reg(REG_CNT_DROPPED, 32'hFFFF_FFFF, 32'd1, "CNT_DROPPED");
  expect_reg(REG_SCHED_CONS, 32'h1F, 32'd3, "SCHED_CONS");
  bus.read(REG_IRQ_STATUS, data);
  sb.check(data[IRQ_RX_RESET_DONE], "IRQ_STATUS.RX_RESET_DONE not set after the receive reset");
endtask
