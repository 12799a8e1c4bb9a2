// Combiner tests of the control unit testbench

// Model registers as written, in the combiner's model layout
function automatic bdg_cmb_model_t model_of(bit [31:0] words[6]);
  bdg_cmb_model_t model;
  model.tau0 = words[0];
  model.tau_rate = words[1];
  model.theta0 = words[2];
  model.fringe = words[3];
  model.t0 = {words[5], words[4]};
  return model;
endfunction

int cmb_model_addr[6] = '{
    REG_CMB_TAU0,
    REG_CMB_TAU_RATE,
    REG_CMB_THETA0,
    REG_CMB_FRINGE,
    REG_CMB_T0_LO,
    REG_CMB_T0_HI
};

task automatic write_model(output bit [31:0] words[6]);
  foreach (words[i]) begin
    words[i] = $urandom();
    wr(cmb_model_addr[i], words[i]);
  end
endtask

// Settings the combiner should see, from the register words
function automatic bdg_cmb_cfg_t cfg_of(bdg_ctl_reg_model model);
  bdg_cmb_cfg_t cfg;
  bit [31:0] w;
  cfg.enable = model.read(REG_CMB_CTRL) & 1;
  cfg.d_ref = model.read(REG_CMB_DREF);
  w = model.read(REG_CMB_BLOCK);
  cfg.ks_log2 = w[3:0];
  cfg.kb_log2 = w[11:8];
  w = model.read(REG_CMB_PHASE_KP);
  cfg.phase_kp = '{mant: w[15:0], shift: w[21:16]};
  w = model.read(REG_CMB_PHASE_KI);
  cfg.phase_ki = '{mant: w[15:0], shift: w[21:16]};
  w = model.read(REG_CMB_DELAY_K);
  cfg.delay_k = '{mant: w[15:0], shift: w[21:16]};
  w = model.read(REG_CMB_FREQ_K);
  cfg.freq_k = '{mant: w[15:0], shift: w[21:16]};
  w = model.read(REG_CMB_LOCK);
  cfg.lock_mag = w[15:0];
  cfg.lock_phase = w[31:16];
  w = model.read(REG_CMB_LOCK_COUNT);
  cfg.lock_count = w[7:0];
  cfg.unlock_count = w[15:8];
  w = model.read(REG_CMB_WEIGHTS);
  cfg.w_a = w[15:0];
  cfg.w_b = w[31:16];
  return cfg;
endfunction

function automatic bdg_cmb_status_t random_status();
  bdg_cmb_status_t status;
  status.aligned = 1'($urandom());
  status.locked = 1'($urandom());
  status.tau = $urandom();
  status.theta = $urandom();
  status.freq_corr = $urandom();
  status.r0_i = $urandom();
  status.r0_q = $urandom();
  status.power_a = $urandom();
  status.power_b = $urandom();
  status.blocks = $urandom();
  return status;
endfunction

// First clock of a write's BVALID, found while the write is under way
task automatic write_rise(int addr, bit [31:0] data, output longint rise);
  rsp_t rsp;
  @(negedge clk);
  #1;
  post_write(addr, data);
  while (!bvalid) @(negedge clk);
  rise = cycle;
  wait_b(rsp);
  check_eq(rsp.resp, AXI_RESP_OKAY, $sformatf("write 0x%04h response", addr));
endtask

function automatic longint event_cycle(ev_kind_e kind, longint from);
  foreach (events[i]) if (events[i].cycle >= from && events[i].kind == kind) return events[i].cycle;
  return -1;
endfunction

task automatic wait_event(ev_kind_e kind, longint from);
  while (event_cycle(kind, from) < 0) @(negedge clk);
endtask

// Reset values, read-back with strobes, read-only registers, the settings on
// cmb.cfg, live status and the copy of the last block's sums
task automatic test_cmb_regs();
  int list[$];
  bdg_cmb_status_t first;
  bdg_cmb_status_t second;
  longint bcycle;

  foreach (bdg_ctl_reg_model::cmb_rw[i]) rd_check(bdg_ctl_reg_model::cmb_rw[i], 0);
  foreach (bdg_ctl_reg_model::cmb_ro[i]) rd_check(bdg_ctl_reg_model::cmb_ro[i], 0);
  check_eq(cmb.cfg, 0, "combiner settings after reset");
  check_eq(cmb.model, 0, "combiner model after reset");
  check(!cmb.model_load, "no model load after reset");
  wr(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  rd_check(REG_IRQ_ENABLE, 32'h0000_7FFF);
  wr(REG_IRQ_ENABLE, 0);

  // Random words with random strobes; CMB_CTRL keeps model_load clear here
  foreach (bdg_ctl_reg_model::cmb_rw[i]) list.push_back(bdg_ctl_reg_model::cmb_rw[i]);
  for (int pass = 0; pass < 3; pass++) begin
    list.shuffle();
    foreach (list[i]) begin
      bit [31:0] data;
      bit [ 3:0] strb;
      data = $urandom();
      strb = pass == 0 ? 4'hF : 4'($urandom());
      if (list[i] == REG_CMB_CTRL) data &= 32'hFFFF_FEFF;
      wr(list[i], data, strb);
      regs.write(list[i], data, strb);
    end
    foreach (list[i]) rd_check(list[i], regs.read(list[i]));
    check_eq(cmb.cfg, cfg_of(regs), $sformatf("settings on cmb.cfg, pass %0d", pass));
    check_eq(cmb.model, 0, "model registers do not reach the combiner without a load");
  end

  // A setting reaches the combiner in the clock BVALID rises
  @(negedge clk);
  #1;
  post_write(REG_CMB_DREF, 32'h0000_1234);
  while (!bvalid) begin
    check_eq(cmb.cfg.d_ref, regs.read(REG_CMB_DREF), "D_ref before the write");
    @(negedge clk);
  end
  check_eq(cmb.cfg.d_ref, 16'h1234, "D_ref from the clock BVALID rises");
  wait_b_cycle(bcycle);
  regs.write(REG_CMB_DREF, 32'h0000_1234, 4'hF);

  // Read-only registers ignore writes
  foreach (bdg_ctl_reg_model::cmb_ro[i]) begin
    wr(bdg_ctl_reg_model::cmb_ro[i], $urandom());
    rd_check(bdg_ctl_reg_model::cmb_ro[i], 0);
  end

  // Live status, and the holding registers still at 0 before any R0_I read
  first = random_status();
  cmb.status = first;
  rd_check(REG_CMB_STATUS, {first.locked, first.aligned});
  rd_check(REG_CMB_TAU, first.tau);
  rd_check(REG_CMB_THETA, first.theta);
  rd_check(REG_CMB_FREQ_CORR, first.freq_corr);
  rd_check(REG_CMB_R0_Q, 0);
  rd_check(REG_CMB_POWER_A, 0);
  rd_check(REG_CMB_POWER_B, 0);
  rd_check(REG_CMB_BLOCKS, 0);

  // R0_I copies the other four; a new block does not show until the next read
  rd_check(REG_CMB_R0_I, first.r0_i);
  second = random_status();
  cmb.status = second;
  rd_check(REG_CMB_R0_Q, first.r0_q);
  rd_check(REG_CMB_POWER_A, first.power_a);
  rd_check(REG_CMB_POWER_B, first.power_b);
  rd_check(REG_CMB_BLOCKS, first.blocks);
  rd_check(REG_CMB_TAU, second.tau);
  rd_check(REG_CMB_R0_I, second.r0_i);
  rd_check(REG_CMB_BLOCKS, second.blocks);
  rd_check(REG_CMB_R0_Q, second.r0_q);
  rd_check(REG_CMB_POWER_A, second.power_a);
  rd_check(REG_CMB_POWER_B, second.power_b);
  cmb.status = '0;

  // The rest of the map still reads as before
  check_all_rw("after the combiner registers");
  foreach (list[i]) rd_check(list[i], regs.read(list[i]));
endtask

// The profile's CMB word, source 3 as a configuration error, and cmb_prof at
// start with the decimation from the CIC ratio and the halfband
task automatic test_cmb_profile();
  sched_entry_t list[$];
  longint unsigned base;
  bit [31:0] cons;

  for (int p = 0; p < PROFILES; p++) rd_check(prof_addr(p, PROF_CMB), 0);
  wr(prof_addr(2, PROF_CMB), 32'hFFFF_FFFF);
  rd_check(prof_addr(2, PROF_CMB), 32'hFFFF_0003);
  wr(prof_addr(2, PROF_CMB), 32'h0000_0000, 4'h4);
  rd_check(prof_addr(2, PROF_CMB), 32'hFF00_0003);
  wr(prof_addr(2, PROF_CMB), 32'h0000_0000, 4'h1);
  rd_check(prof_addr(2, PROF_CMB), 32'hFF00_0000);

  set_profile(0, 12, 1024, 16, 7, 64, 4);
  set_profile(1, 0, 1024, 16, 7, 64, 2048);
  set_profile(2, 5, 1024, 16, 7, 64, 7);
  set_profile(3, 30, 1024, 16, 7, 64, 1);
  set_cmb_profile(0, 0, 0, 0);
  set_cmb_profile(1, 1, 16'h1234, 1);
  set_cmb_profile(2, 2, 16'hFFFF, 1);
  set_cmb_profile(3, 3, 16'h0042, 0);
  set_ctrl(1, 0);

  for (int round = 0; round < 3; round++) begin
    list.delete();
    rd(REG_SCHED_CONS, cons);
    base = now_time() + 1500;
    for (int j = 0; j < 8; j++) begin
      list.push_back('{base, $urandom_range(4, 300), $urandom(), $urandom(), j % 4});
      base += $urandom_range(100, 500);
    end
    run_schedule(list, cons);
    // Profile 3 turns valid with source 2, profile 2 invalid with source 3
    if (round == 0) begin
      set_cmb_profile(3, 2, 16'h0042, 0);
      set_cmb_profile(2, 3, 16'hFFFF, 1);
    end else begin
      set_cmb_profile(2, round, 16'h8001, 0);
      set_cmb_profile(0, 3, 0, 1);
    end
  end
  rd(REG_CNT_OPENED, cons);
  check(cons > 0, "some windows opened");
endtask

// Every window event moved by CMB_WIN_DELAY as latched at the head clock,
// with win_time on the start alone and the missed check on the moved start
task automatic test_cmb_delay();
  sched_entry_t list[$];
  longint unsigned base;
  longint from;
  longint issue;
  longint bcycle;
  longint latency;
  bit [31:0] cons;
  bdg_ctl_sched_model model;

  set_profile(0, 37);
  set_profile(1, 0);
  set_profile(2, 1);
  set_profile(3, 200);
  set_ctrl(1, 0);

  // The example of the specification: delay 100, G = 37, N = 300
  set_win_delay(100);
  list.push_back('{now_time() + 1000, 300, 5, 6, 0});
  from = cycle;
  run_schedule(list, 0);
  check_eq(time_at[event_cycle(EV_START, from)], list[0].start + 100, "start clock");
  check_eq(time_at[event_cycle(EV_OPEN, from)], list[0].start + 137, "open clock");
  check_eq(time_at[event_cycle(EV_CLOSE, from)], list[0].start + 437, "close clock");
  check_eq(last_desc.win_time, list[0].start, "win_time stays the start");

  // Random lists, a new delay per round, and delays rewritten while entries
  // wait at the head
  for (int round = 0; round < 4; round++) begin
    list.delete();
    rd(REG_SCHED_CONS, cons);
    set_win_delay(round == 0 ? 0 : $urandom_range(2000, 3000));
    base = now_time() + 2500;
    for (int j = 0; j < 8; j++) begin
      list.push_back('{base, $urandom_range(4, 400), $urandom(), $urandom(), $urandom_range(3)});
      base += $urandom_range(20, 900);
    end
    ready_pct = round == 3 ? 70 : 100;
    // The rewrites start once run_schedule has written its entries, because
    // both threads share the write response queue
    fork
      run_schedule(list, cons);
      begin
        if (round >= 2) begin
          idle(500);
          for (int n = 0; n < 6; n++) begin
            set_win_delay($urandom_range(0, 2000));
            idle($urandom_range(50, 600));
          end
        end
      end
    join
    ready_pct = 100;
  end

  // The missed boundary on the moved start: with a delay of 3000 the start
  // itself has passed by thousands of clocks at the head clock, and only
  // S + 3000 against the head clock decides
  @(negedge clk);
  #1;
  issue = cycle;
  post_write(REG_UW_LO, 0);
  wait_b_cycle(bcycle);
  latency = bcycle - issue;
  set_win_delay(3000);
  for (int lead = 6; lead <= 9; lead++) begin
    longint unsigned start;
    rd(REG_SCHED_CONS, cons);
    start = now_time() + 400 - 3000;
    model = new();
    model.group_delay = '{37, 0, 0, 0};
    model.prof_valid = '{1, 1, 1, 1};
    model.cic = '{4, 4, 4, 4};
    model.first_slot = cons % 16;
    model.first_id = takes_since(0);
    list.delete();
    list.push_back('{start, 40, 1, 2, 0});
    write_entry(cons % 16, list[0]);
    while (now_time() + latency + lead != start + 3000) @(negedge clk);
    #1;
    issue = cycle;
    post_write(REG_SCHED_PROD, (cons + 1) % 32);
    wait_b_cycle(bcycle);
    check_eq(time_at[bcycle] + lead, start + 3000, "head clock placed as planned");
    model.entries = list;
    model.avail   = '{bcycle};
    idle(400);
    model.ready_at = ready_at;
    model.time_at = time_at;
    model.page_at = page_at;
    model.win_delay_at = win_delay_at;
    model.run();
    compare_events(model, issue);
    check_eq(takes_since(issue), 1, "one take per entry");
    foreach (events[i]) begin
      if (events[i].cycle >= issue && events[i].kind == EV_TAKE) begin
        check_eq(events[i].missed, lead < 8, $sformatf("missed with the head clock %0d ahead", lead
                 ));
        check_eq(events[i].win_time, start, "win_time of the entry");
      end
    end
  end
  set_win_delay(0);
endtask

// Model load at once, deferred to a window's close or cut, during a receive
// reset, and the model held between loads
task automatic test_cmb_load();
  bit [31:0] words[6];
  bit [31:0] later[6];
  bdg_cmb_model_t held;
  sched_entry_t list[$];
  longint rise;
  longint from;
  longint close_clock;
  longint latency;
  int loads;
  rsp_t rsp;
  rsp_t rsp2;

  // At once with no window open: one clock after BVALID rises
  write_model(words);
  check_eq(cmb.model, 0, "model held before the load");
  loads = load_log.size();
  write_rise(REG_CMB_CTRL, 32'h100, rise);
  idle(3);
  check_eq(load_log.size(), loads + 1, "one load");
  check_eq(load_log[loads], rise + 1, "load in the clock after BVALID rises");
  check_eq(load_model_log[loads], model_of(words), "model in the load clock");
  check_eq(cmb.model, model_of(words), "model after the load");
  rd_check(REG_CMB_CTRL, 0);
  rd_check(REG_CMB_STATUS, 0);

  // Later writes do nothing until the next load
  write_model(later);
  idle(5);
  check_eq(cmb.model, model_of(words), "model held after new writes");
  rd_check(REG_CMB_TAU0, later[0]);
  rd_check(REG_CMB_T0_HI, later[5]);
  words = later;

  // The pending bit is seen by a read one clock after BVALID only
  wr(REG_CMB_CTRL, 32'h1);
  for (int lag = 0; lag < 3; lag++) begin
    loads = load_log.size();
    @(negedge clk);
    #1;
    post_write(REG_CMB_CTRL, 32'h101);
    post_read(REG_CMB_CTRL, lag);
    wait_b(rsp);
    wait_r(rsp2);
    check_eq(rsp2.cycle - rsp.cycle, lag, "read lag behind the write");
    check_eq(rsp2.data, lag == 1 ? 32'h101 : 32'h1, $sformatf(
             "CMB_CTRL read %0d clocks after the load write", lag));
    idle(2);
    check_eq(load_log.size(), loads + 1, "one load per write");
    check_eq(load_log[loads], rsp.cycle + 1, "load one clock after BVALID");
  end
  check_eq(cmb.model, model_of(words), "model of the last load");

  // Deferred to the close, with writes before the close in the load
  set_profile(0, 20);
  set_ctrl(1, 0);
  from = cycle;
  list.push_back('{now_time() + 600, 700, 1, 2, 0});
  write_entry(0, list[0]);
  wr(REG_SCHED_PROD, 1);
  wait_event(EV_OPEN, from);
  idle(10);
  write_model(words);
  loads = load_log.size();
  write_rise(REG_CMB_CTRL, 32'h101, rise);
  wr(REG_CMB_CTRL, 32'h101);
  rd_check(REG_CMB_CTRL, 32'h101);
  rd_check(REG_CMB_STATUS, 32'h100);
  words[0] = $urandom();
  wr(REG_CMB_TAU0, words[0]);
  check_eq(cmb.model, model_of(later), "model held while the window is open");
  check_eq(load_log.size(), loads, "no load while the window is open");
  wait_event(EV_CLOSE, from);
  close_clock = event_cycle(EV_CLOSE, from);
  idle(3);
  check_eq(load_log.size(), loads + 1, "one load for two writes");
  check_eq(load_log[loads], close_clock, "load in the close clock");
  check_eq(load_model_log[loads], model_of(words), "model as written before the close");
  rd_check(REG_CMB_CTRL, 32'h1);

  // Deferred to the cut by the next start
  from = cycle;
  list.delete();
  list.push_back('{now_time() + 600, 900, 3, 4, 0});
  list.push_back('{now_time() + 1000, 400, 5, 6, 0});
  write_entry(1, list[0]);
  write_entry(2, list[1]);
  wr(REG_SCHED_PROD, 3);
  wait_event(EV_OPEN, from);
  write_model(words);
  loads = load_log.size();
  write_rise(REG_CMB_CTRL, 32'h101, rise);
  wait_event(EV_CUT, from);
  idle(3);
  check_eq(load_log.size(), loads + 1, "one load at the cut");
  check_eq(load_log[loads], event_cycle(EV_CUT, from), "load in the cut clock");
  check_eq(load_model_log[loads], model_of(words), "model loaded at the cut");

  // A receive reset ends the open window: the load comes in its second clock
  wait_event(EV_OPEN, event_cycle(EV_CUT, from) + 1);
  write_model(words);
  loads = load_log.size();
  write_rise(REG_CMB_CTRL, 32'h101, rise);
  idle(5);
  check_eq(load_log.size(), loads, "no load before the reset");
  write_rise(REG_CTRL, 32'h101, rise);
  idle(RX_RESET_CYCLES + 4);
  check_eq(load_log.size(), loads + 1, "one load in the receive reset");
  check_eq(load_log[loads], rise + 2, "load in the second clock of the reset");
  check_eq(load_model_log[loads], model_of(words), "model loaded in the reset");
  check_eq(cmb.model, model_of(words), "model kept through the receive reset");

  // A second load write whose BVALID rises in the close clock is taken by the
  // pending load, and one a clock later starts its own
  @(negedge clk);
  #1;
  from = cycle;
  post_write(REG_UW_LO, 0);
  wait_b(rsp);
  latency = rsp.cycle - from;
  wr(REG_CTRL, 32'h1);
  for (int offset = 0; offset < 2; offset++) begin
    longint unsigned close_time;
    bit [31:0] cons;
    rd(REG_SCHED_CONS, cons);
    list.delete();
    list.push_back('{now_time() + 600, 300, 7, 8, 0});
    close_time = list[0].start + 20 + 300;
    write_entry(cons % 16, list[0]);
    from = cycle;
    wr(REG_SCHED_PROD, (cons + 1) % 32);
    wait_event(EV_OPEN, from);
    write_model(words);
    loads = load_log.size();
    write_rise(REG_CMB_CTRL, 32'h101, rise);
    while (now_time() + latency != close_time + offset) @(negedge clk);
    #1;
    post_write(REG_CMB_CTRL, 32'h101);
    wait_b(rsp);
    check_eq(time_at[rsp.cycle], close_time + offset, "second write placed as planned");
    idle(4);
    close_clock = event_cycle(EV_CLOSE, from);
    check_eq(time_at[close_clock], close_time, "close clock");
    check_eq(load_log.size(), loads + 1 + offset, $sformatf(
             "loads for a second write %0d clocks after the close", offset));
    check_eq(load_log[loads], close_clock, "first load in the close clock");
    if (offset == 1) check_eq(load_log[loads+1], rsp.cycle + 1, "second load one clock later");
    rd_check(REG_CMB_CTRL, 32'h1);
  end
endtask

// The five combiner interrupt bits, their clearing and the receive reset
task automatic test_cmb_irq();
  longint rise;
  bit [31:0] value;
  bdg_cmb_evt_t one;
  int bits[5] = '{
      IRQ_CMB_ALIGN_ERR,
      IRQ_CMB_DELAY_ERR,
      IRQ_CMB_LOCK,
      IRQ_CMB_UNLOCK,
      IRQ_CMB_FALLBACK
  };

  wr(REG_IRQ_ENABLE, 32'h7FFF);
  foreach (bits[b]) begin
    one = '0;
    case (b)
      0: one.align_err = 1;
      1: one.delay_err = 1;
      2: one.lock = 1;
      3: one.unlock = 1;
      default: one.fallback = 1;
    endcase
    @(negedge clk);
    cmb.evt = one;
    @(negedge clk);
    cmb.evt = '0;
    check(!irq, "irq waits one clock after the status bit");
    @(negedge clk);
    check(irq, "irq follows a combiner bit");
    rd_check(REG_IRQ_STATUS, 1 << bits[b]);
    wr(REG_IRQ_STATUS, ~(1 << bits[b]));
    rd_check(REG_IRQ_STATUS, 1 << bits[b]);
    wr(REG_IRQ_STATUS, 1 << bits[b]);
    rd_check(REG_IRQ_STATUS, 0);
    idle(2);
    check(!irq, "irq drops after the clear");
  end

  // Masked bit, then all five at once
  wr(REG_IRQ_ENABLE, 32'h7FFF & ~(1 << IRQ_CMB_LOCK));
  @(negedge clk);
  cmb.evt.lock = 1;
  @(negedge clk);
  cmb.evt = '0;
  idle(3);
  check(!irq, "masked combiner bit keeps irq low");
  @(negedge clk);
  cmb.evt = '1;
  @(negedge clk);
  cmb.evt = '0;
  rd_check(REG_IRQ_STATUS, 32'h7C00);
  wr(REG_IRQ_STATUS, 32'h7FFF);

  // Events in a receive reset: taken only when rx_rst_n was high the clock
  // before, so in clock e + 1 and e + 18 but not e + 2, e + 10 or e + 17
  @(negedge clk);
  #1;
  post_write(REG_CTRL, 32'h100);
  while (!bvalid) @(negedge clk);
  rise = cycle;
  foreach (bits[b]) begin
    longint at;
    at = b == 0 ? rise + 1 : b == 1 ? rise + 2 : b == 2 ? rise + 10 : b == 3 ? rise + 17 : rise + 18;
    while (cycle < at) @(negedge clk);
    check_eq(cycle, at, "event placed in its clock");
    cmb.evt = '0;
    case (b)
      0: cmb.evt.align_err = 1;
      1: cmb.evt.delay_err = 1;
      2: cmb.evt.lock = 1;
      3: cmb.evt.unlock = 1;
      default: cmb.evt.fallback = 1;
    endcase
    @(negedge clk);
    cmb.evt = '0;
  end
  wait_b_cycle(rise);
  rd(REG_IRQ_STATUS, value);
  check_eq(value & 32'h7C00, (1 << IRQ_CMB_ALIGN_ERR) | (1 << IRQ_CMB_FALLBACK),
           "combiner bits around the receive reset");
  check(value[IRQ_RX_RESET_DONE], "IRQ_RX_RESET_DONE set");
endtask

// Register accesses in the first clock after each reset, and what each reset
// does to the combiner registers
task automatic test_cmb_resets();
  bit [31:0] words[6];
  bdg_cmb_status_t status;
  longint rise;
  int list[$];
  int loads;
  rsp_t rsp;

  foreach (bdg_ctl_reg_model::cmb_rw[i]) list.push_back(bdg_ctl_reg_model::cmb_rw[i]);
  foreach (list[i]) begin
    bit [31:0] data;
    data = $urandom() | 32'h1;
    if (list[i] == REG_CMB_CTRL) data = 32'h1;
    wr(list[i], data);
    regs.write(list[i], data, 4'hF);
  end
  write_model(words);
  foreach (words[i]) regs.write(cmb_model_addr[i], words[i], 4'hF);
  wr(REG_CMB_CTRL, 32'h101);
  idle(2);
  status = random_status();
  cmb.status = status;
  rd_check(REG_CMB_R0_I, status.r0_i);
  cmb.evt.lock = 1;
  @(negedge clk);
  cmb.evt = '0;

  // Receive reset: everything kept, a read and a write in its first clock
  // after
  write_rise(REG_CTRL, 32'h100, rise);
  rd_check(REG_CMB_LOCK, regs.read(REG_CMB_LOCK));
  while (cycle < rise + RX_RESET_CYCLES) @(negedge clk);
  check(!rx_rst_n, "chain in its last clock of the receive reset");
  #1;
  post_read(REG_CMB_DREF);
  post_write(REG_CMB_WEIGHTS, 32'h5A5A_A5A5);
  wait_r(rsp);
  check_eq(rsp.resp, AXI_RESP_OKAY, "read in the first clock after the receive reset");
  check_eq(rsp.data, regs.read(REG_CMB_DREF), "D_ref kept by the receive reset");
  wait_b(rsp);
  check_eq(rsp.resp, AXI_RESP_OKAY, "write in the first clock after the receive reset");
  regs.write(REG_CMB_WEIGHTS, 32'h5A5A_A5A5, 4'hF);
  foreach (list[i]) rd_check(list[i], regs.read(list[i]));
  check_eq(cmb.cfg, cfg_of(regs), "settings kept by the receive reset");
  check_eq(cmb.model, model_of(words), "model kept by the receive reset");
  rd_check(REG_CMB_POWER_B, status.power_b);
  rd(REG_IRQ_STATUS, words[0]);
  check(words[0][IRQ_CMB_LOCK], "interrupt bit kept by the receive reset");

  // Full reset in the middle of a model load, with accesses in its first
  // clock after
  wr(REG_CMB_TAU0, 32'h1234_5678);
  @(negedge clk);
  #1;
  post_write(REG_CMB_CTRL, 32'h101);
  @(negedge clk);
  rst_n <= 1'b0;
  @(negedge clk);
  aw_q.delete();
  w_q.delete();
  ar_q.delete();
  ar_delay_q.delete();
  repeat (3) @(negedge clk);
  rst_n <= 1'b1;
  b_q.delete();
  r_q.delete();
  b_rise_q.delete();
  r_rise_q.delete();
  regs.reset();
  for (int p = 0; p < PROFILES; p++) prof_ok[p] = 0;
  page_now = 0;
  loads = load_log.size();
  #1;
  post_read(REG_CMB_CTRL);
  post_write(REG_CMB_DREF, 32'h0000_0777);
  wait_r(rsp);
  check_eq(rsp.resp, AXI_RESP_OKAY, "read in the first clock after rst_n");
  check_eq(rsp.data, 0, "CMB_CTRL after rst_n");
  wait_b(rsp);
  check_eq(rsp.resp, AXI_RESP_OKAY, "write in the first clock after rst_n");
  regs.write(REG_CMB_DREF, 32'h0000_0777, 4'hF);
  foreach (list[i]) rd_check(list[i], regs.read(list[i]));
  check_eq(cmb.cfg, cfg_of(regs), "settings after rst_n");
  check_eq(cmb.model, 0, "model after rst_n");
  rd_check(REG_CMB_STATUS, {status.locked, status.aligned});
  rd_check(REG_CMB_R0_Q, 0);
  rd_check(REG_CMB_BLOCKS, 0);
  rd_check(REG_IRQ_STATUS, 0);
  idle(4);
  check_eq(load_log.size(), loads, "no load after rst_n");
  cmb.status = '0;
endtask
