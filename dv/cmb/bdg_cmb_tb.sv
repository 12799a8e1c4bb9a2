// Combiner unit testbench: bdg_cmb between two sample ports and two front ends
module bdg_cmb_tb;
  import bdg_pkg::*;
  import bdg_cmb_tb_pkg::*;

  localparam int LINE_SAMPLES = 1024;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n;
  logic rx_rst_n;
  logic [TIME_W-1:0] time_now;

  always #5 clk = ~clk;

  logic s_axis_iq_tvalid;
  logic s_axis_iq_tready;
  logic [31:0] s_axis_iq_tdata;
  logic s_axis_iq_tuser;
  logic s_axis_iq_b_tvalid;
  logic s_axis_iq_b_tready;
  logic [31:0] s_axis_iq_b_tdata;
  logic s_axis_iq_b_tuser;
  logic fe_valid;
  logic [31:0] fe_a_data;
  logic [31:0] fe_b_data;
  logic fe_a_ready;
  logic fe_b_ready;

  bdg_fe_ctl_if fe_ctl ();
  bdg_win_if win_a ();
  bdg_win_if win_b ();
  bdg_win_if win ();
  bdg_cmb_ctl_if cmb_ctl ();
  bdg_cmb_rec_if rec ();

  bdg_cmb #(
      .LINE_SAMPLES(LINE_SAMPLES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_rst_n          (rx_rst_n),
      .time_now          (time_now),
      .s_axis_iq_tvalid  (s_axis_iq_tvalid),
      .s_axis_iq_tready  (s_axis_iq_tready),
      .s_axis_iq_tdata   (s_axis_iq_tdata),
      .s_axis_iq_tuser   (s_axis_iq_tuser),
      .s_axis_iq_b_tvalid(s_axis_iq_b_tvalid),
      .s_axis_iq_b_tready(s_axis_iq_b_tready),
      .s_axis_iq_b_tdata (s_axis_iq_b_tdata),
      .s_axis_iq_b_tuser (s_axis_iq_b_tuser),
      .fe_valid          (fe_valid),
      .fe_a_data         (fe_a_data),
      .fe_b_data         (fe_b_data),
      .fe_ctl            (fe_ctl),
      .win_a             (win_a),
      .win_b             (win_b),
      .win               (win),
      .ctl               (cmb_ctl),
      .rec               (rec)
  );

  bdg_fe u_fe_a (
      .clk             (clk),
      .rst_n           (rx_rst_n),
      .s_axis_iq_tvalid(fe_valid),
      .s_axis_iq_tready(fe_a_ready),
      .s_axis_iq_tdata (fe_a_data),
      .ctl             (fe_ctl),
      .win             (win_a)
  );

  bdg_fe u_fe_b (
      .clk             (clk),
      .rst_n           (rx_rst_n),
      .s_axis_iq_tvalid(fe_valid),
      .s_axis_iq_tready(fe_b_ready),
      .s_axis_iq_tdata (fe_b_data),
      .ctl             (fe_ctl),
      .win             (win_b)
  );

  // ---------------------------------------------------------------------------
  // Checks and common state
  // ---------------------------------------------------------------------------

  string test;
  int seed;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  bdg_rng rng;
  cmb_source source;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $error("cmb tb at clock %0d: %s", cycle, what);
    end
  endfunction

  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Instants and the two ports
  // ---------------------------------------------------------------------------

  typedef struct {
    longint      instant;
    longint      due;
    logic [31:0] data;
    bit          mark;
  } beat_t;

  bit traffic = 0;
  longint instant = 0;
  int rate_percent = 40;
  int hold_a = 0;
  int hold_b = 25;
  int delay_a = 0;
  int delay_b = 0;
  int mark_period = 200;
  int b_mark_shift = 0;
  bit a_marks = 1;
  bit b_marks = 1;
  bit b_on = 1;
  int b_skip = 0;
  int b_extra = 0;
  beat_t queue_a[$];
  beat_t queue_b[$];

  // Truth of the second antenna, as the generator applies it
  real true_tau = 0.0;
  real true_turn0 = 0.0;
  real true_fringe = 0.0;

  function automatic void new_instant();
    beat_t beat;
    real   turn = true_turn0 + true_fringe * real'(time_now);
    beat.instant = instant;
    beat.due = cycle + delay_a;
    beat.data = source.sample_a(instant);
    beat.mark = a_marks && instant % mark_period == 0;
    queue_a.push_back(beat);
    if (b_on && b_skip > 0) begin
      b_skip--;
    end else if (b_on) begin
      beat.due  = cycle + delay_b;
      beat.data = source.sample_b(instant, true_tau, turn - $floor(turn));
      beat.mark = b_marks && (instant - b_mark_shift) % mark_period == 0;
      queue_b.push_back(beat);
      while (b_extra > 0) begin
        b_extra--;
        beat.mark = 0;
        queue_b.push_back(beat);
      end
    end
    instant++;
  endfunction

  // A port holds a beat back only while it is at most 3 clocks late
  function automatic bit port_ready(ref beat_t queue[$], input int hold);
    if (queue.size() == 0 || queue[0].due > cycle) return 0;
    return queue[0].due + 3 < cycle || int'(rng.range(0, 99)) >= hold;
  endfunction

  // Instants of the beats on the ports, for the checks
  longint a_port_instant;
  longint b_port_instant;

  function automatic void drive_ports();
    if (port_ready(queue_a, hold_a)) begin
      s_axis_iq_tvalid <= 1'b1;
      s_axis_iq_tdata  <= queue_a[0].data;
      s_axis_iq_tuser  <= queue_a[0].mark;
      a_port_instant   <= queue_a[0].instant;
      void'(queue_a.pop_front());
    end else begin
      s_axis_iq_tvalid <= 1'b0;
      s_axis_iq_tdata  <= 32'(rng.next());
      s_axis_iq_tuser  <= 1'(rng.next());
    end
    if (port_ready(queue_b, hold_b)) begin
      s_axis_iq_b_tvalid <= 1'b1;
      s_axis_iq_b_tdata  <= queue_b[0].data;
      s_axis_iq_b_tuser  <= queue_b[0].mark;
      b_port_instant     <= queue_b[0].instant;
      void'(queue_b.pop_front());
    end else begin
      s_axis_iq_b_tvalid <= 1'b0;
      s_axis_iq_b_tdata  <= 32'(rng.next());
      s_axis_iq_b_tuser  <= 1'(rng.next());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // A path: one pair per A beat, CMB_LATENCY clocks later, A read at D_ref
  // ---------------------------------------------------------------------------

  typedef struct {
    longint      due;
    logic [31:0] data;
    longint      index;
  } fe_expect_t;

  logic [31:0] a_written[$];
  longint a_instant[$];
  fe_expect_t fe_expect[$];
  int dref_used = 0;
  int dref_pending = -1;
  bit cmb_window = 0;
  int a_path_errors = 0;
  longint pairs = 0;

  function automatic void check_a_path();
    if (fe_valid) begin
      pairs++;
      if (fe_expect.size() == 0) begin
        check(0, "fe_valid without an A beat");
      end else begin
        fe_expect_t wanted = fe_expect.pop_front();
        check(wanted.due == cycle, $sformatf(
              "pair of A beat %0d in clock %0d, expected %0d", wanted.index, cycle, wanted.due));
        if (fe_a_data != wanted.data) begin
          a_path_errors++;
          check(0, $sformatf(
                "A beat %0d: fe_a_data %08h, expected %08h", wanted.index, fe_a_data, wanted.data));
        end else begin
          checks++;
        end
      end
    end else if (fe_expect.size() > 0 && fe_expect[0].due <= cycle) begin
      check(0, $sformatf("no pair for A beat %0d", fe_expect[0].index));
      void'(fe_expect.pop_front());
    end
  endfunction

  function automatic void take_a_beat();
    longint j = a_written.size();
    fe_expect_t wanted;
    a_written.push_back(s_axis_iq_tdata);
    a_instant.push_back(a_port_instant);
    wanted.due   = cycle + CMB_LATENCY;
    wanted.index = j;
    wanted.data  = j >= dref_used ? a_written[j-dref_used] : 32'd0;
    fe_expect.push_back(wanted);
  endfunction

  // ---------------------------------------------------------------------------
  // Window state as the combiner sees it on fe_ctl
  // ---------------------------------------------------------------------------

  function automatic void follow_windows();
    bit closing = cmb_window && (fe_ctl.close || fe_ctl.open);
    if (closing || !cmb_window) begin
      if (dref_pending >= 0) dref_used = dref_pending;
      dref_pending = -1;
    end
    if (fe_ctl.close) cmb_window = 0;
    if (fe_ctl.open) cmb_window = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked harness: time counter, ports, A path and monitors, in this order
  // ---------------------------------------------------------------------------

  logic   rst_n_last = 1'b0;
  logic   rx_rst_n_last = 1'b0;
  longint first_clock_beats = 0;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "cmb tb: watchdog after %0d clocks", cycle);
    check(s_axis_iq_tready === rx_rst_n && s_axis_iq_b_tready === rx_rst_n,
          "tready differs from rx_rst_n");
    if (!rx_rst_n) begin
      a_written.delete();
      a_instant.delete();
      fe_expect.delete();
      check(fe_valid !== 1'b1, "fe_valid in receive reset");
    end else begin
      check_a_path();
      if (s_axis_iq_tvalid && s_axis_iq_tready) begin
        take_a_beat();
        if (!rx_rst_n_last) first_clock_beats++;
      end
    end
    follow_windows();
    if (traffic && int'(rng.range(0, 99)) < rate_percent) new_instant();
    drive_ports();
    rst_n_last <= rst_n;
    rx_rst_n_last <= rx_rst_n;
    time_now <= time_now + 1;
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Output and record monitors
  // ---------------------------------------------------------------------------

  typedef struct {
    int           id;
    int           profile_source;
    bit           enabled;
    longint       open_cycle;
    bdg_sample_t  out[$];
    bdg_sample_t  a[$];
    bdg_sample_t  b[$];
    bit           have_record;
    bdg_cmb_rec_t record;
  } window_t;

  window_t windows[$];
  bdg_cmb_rec_t records[$];
  int record_ids[$];

  always @(posedge clk) begin
    if (rst_n && rx_rst_n) begin
      if (win_a.valid && win_a.in_win) begin
        foreach (windows[w])
        if (windows[w].id == int'(win_a.burst_id)) windows[w].a.push_back(win_a.sample);
      end
      if (win_b.valid && win_a.in_win) begin
        foreach (windows[w])
        if (windows[w].id == int'(win_a.burst_id)) windows[w].b.push_back(win_b.sample);
      end
      if (win.valid && win.in_win) begin
        foreach (windows[w])
        if (windows[w].id == int'(win.burst_id)) windows[w].out.push_back(win.sample);
      end
      if (rec.valid) begin
        records.push_back(rec.rec);
        record_ids.push_back(int'(rec.burst_id));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events, and B beats by instant
  // ---------------------------------------------------------------------------

  longint align_err_at[$];
  longint delay_err_at[$];
  longint lock_at[$];
  longint unlock_at[$];
  longint fallback_at[$];
  logic [31:0] b_by_instant[longint];
  longint a_mark_at[$];
  longint b_mark_at[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmb_ctl.evt.align_err) align_err_at.push_back(cycle);
      if (cmb_ctl.evt.delay_err) delay_err_at.push_back(cycle);
      if (cmb_ctl.evt.lock) lock_at.push_back(cycle);
      if (cmb_ctl.evt.unlock) unlock_at.push_back(cycle);
      if (cmb_ctl.evt.fallback) fallback_at.push_back(cycle);
      check(!$isunknown(cmb_ctl.evt), "unknown event bits");
    end
    if (rx_rst_n && s_axis_iq_b_tvalid) begin
      b_by_instant[b_port_instant] = s_axis_iq_b_tdata;
      if (s_axis_iq_b_tuser) b_mark_at.push_back(cycle);
    end
    if (rx_rst_n && s_axis_iq_tvalid && s_axis_iq_tuser) a_mark_at.push_back(cycle);
  end

  function automatic void clear_events();
    align_err_at.delete();
    delay_err_at.delete();
    lock_at.delete();
    unlock_at.delete();
    fallback_at.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus tasks
  // ---------------------------------------------------------------------------

  bdg_fe_prof_t  fe_prof;
  bdg_cmb_prof_t cmb_prof;

  // Unity front end: R = 1, no halfband, the FIR's centre tap alone
  function automatic bdg_fe_prof_t unity_profile();
    bdg_fe_prof_t prof = '0;
    prof.cic_ratio = 12'd1;
    prof.cic_shift = '0;
    prof.cic_gain = 16'd32768;
    prof.hb_enable = 1'b0;
    prof.agc_hold = 1'b1;
    prof.agc_target = 12'd1000;
    prof.agc_shift = 4'd4;
    prof.fir_taps[FIR_HALF_TAPS-1] = 18'd65536;
    return prof;
  endfunction

  task automatic idle_fe_ctl();
    fe_ctl.start <= 1'b0;
    fe_ctl.open <= 1'b0;
    fe_ctl.close <= 1'b0;
    fe_ctl.close_cut <= 1'b0;
    fe_ctl.open_id <= '0;
  endtask

  task automatic start_run(bdg_cmb_source_e use_source);
    fe_ctl.start <= 1'b1;
    fe_ctl.prof <= fe_prof;
    fe_ctl.doppler <= '0;
    fe_ctl.doppler_rate <= '0;
    cmb_prof.source = use_source;
    fe_ctl.cmb_prof <= cmb_prof;
    @(posedge clk);
    fe_ctl.start <= 1'b0;
    fe_ctl.cmb_prof <= '{
        source: bdg_cmb_source_e'(rng.range(0, 3)),
        decim: 13'(rng.next()),
        freq_scale: 16'(rng.next())
    };
  endtask

  int next_id = 1;

  task automatic open_window(bdg_cmb_source_e use_source);
    window_t window;
    window.id = next_id;
    window.profile_source = int'(use_source);
    window.enabled = cmb_ctl.cfg.enable;
    window.open_cycle = cycle;
    window.have_record = 0;
    windows.push_back(window);
    fe_ctl.open <= 1'b1;
    fe_ctl.open_id <= 8'(next_id);
    @(posedge clk);
    fe_ctl.open <= 1'b0;
    next_id = (next_id + 1) % 256;
  endtask

  task automatic close_window(bit cut);
    fe_ctl.close <= 1'b1;
    fe_ctl.close_cut <= cut;
    @(posedge clk);
    fe_ctl.close <= 1'b0;
    fe_ctl.close_cut <= 1'b0;
  endtask

  // Start, open after the front end has filled, keep open, close
  task automatic run_window(bdg_cmb_source_e use_source, int length);
    start_run(use_source);
    wait_clocks(80);
    open_window(use_source);
    wait_clocks(length);
    close_window(0);
  endtask

  task automatic set_enable(bit enable);
    cmb_ctl.cfg.enable <= enable;
    @(posedge clk);
  endtask

  // D_ref as ctl passes it on: taken at once between windows, else at the close
  task automatic write_dref(int value);
    cmb_ctl.cfg.d_ref <= 16'(value);
    @(posedge clk);
    dref_pending = value;
  endtask

  task automatic rx_reset(int clocks);
    rx_rst_n <= 1'b0;
    wait_clocks(clocks);
    rx_rst_n <= 1'b1;
  endtask

  task automatic full_reset(int clocks);
    rst_n <= 1'b0;
    rx_rst_n <= 1'b0;
    wait_clocks(clocks);
    rst_n <= 1'b1;
    rx_rst_n <= 1'b1;
  endtask

  function automatic bdg_cmb_cfg_t default_cfg();
    bdg_cmb_cfg_t cfg = '0;
    cfg.ks_log2 = 4'd4;
    cfg.kb_log2 = 4'd0;
    cfg.lock_count = 8'd2;
    cfg.unlock_count = 8'd2;
    cfg.w_a = 16'd23170;
    cfg.w_b = 16'd23170;
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // End-of-test checks on windows and records
  // ---------------------------------------------------------------------------

  function automatic bit same_samples(bdg_sample_t seen[$], bdg_sample_t expected[$], string what);
    int wrong = 0;
    if (seen.size() != expected.size()) begin
      check(0, $sformatf("%s: %0d samples, expected %0d", what, seen.size(), expected.size()));
      return 0;
    end
    foreach (seen[n]) begin
      if (seen[n] !== expected[n]) begin
        wrong++;
        if (wrong <= 3)
          check(0, $sformatf(
                "%s sample %0d: %0d,%0d expected %0d,%0d",
                what,
                n,
                seen[n].i,
                seen[n].q,
                expected[n].i,
                expected[n].q
                ));
      end
    end
    check(wrong == 0, $sformatf("%s: %0d of %0d samples differ", what, wrong, seen.size()));
    return wrong == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_a_path();
    int lengths[3] = '{300, 500, 700};
    source.random_data = 1;
    traffic = 1;
    // D_ref = 0 straight through
    rate_percent = 45;
    for (int k = 0; k < 2; k++) run_window(CMB_SOURCE_A, lengths[k]);
    // D_ref above zero, written between windows, then one written while a window is open
    write_dref(37);
    run_window(CMB_SOURCE_A, 400);
    start_run(CMB_SOURCE_A);
    wait_clocks(80);
    open_window(CMB_SOURCE_A);
    wait_clocks(150);
    write_dref(500);
    wait_clocks(150);
    close_window(1);
    wait_clocks(200);
    rate_percent = 30;
    hold_a = 40;
    run_window(CMB_SOURCE_A, 600);
    traffic = 0;
    wait_clocks(300);
    foreach (windows[w]) begin
      check(windows[w].out.size() > 0, $sformatf("window %0d has no output", windows[w].id));
      void'(same_samples(windows[w].out, windows[w].a, $sformatf("window %0d A", windows[w].id)));
    end
    check(a_path_errors == 0, $sformatf("%0d A samples differ", a_path_errors));
    check(pairs > 1000, $sformatf("only %0d pairs", pairs));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "cmb_a_path";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(longint'(seed));
    source = new(rng);
    fe_prof = unity_profile();
    cmb_prof = '{source: CMB_SOURCE_A, decim: 13'd1, freq_scale: 16'd0};
    idle_fe_ctl();
    fe_ctl.prof <= fe_prof;
    fe_ctl.cmb_prof <= cmb_prof;
    fe_ctl.doppler <= '0;
    fe_ctl.doppler_rate <= '0;
    cmb_ctl.cfg <= default_cfg();
    cmb_ctl.model <= '0;
    cmb_ctl.model_load <= 1'b0;
    s_axis_iq_tvalid <= 1'b0;
    s_axis_iq_b_tvalid <= 1'b0;
    s_axis_iq_tdata <= '0;
    s_axis_iq_b_tdata <= '0;
    s_axis_iq_tuser <= 1'b0;
    s_axis_iq_b_tuser <= 1'b0;
    time_now <= 64'(rng.next() >> 20);
    full_reset(4);

    case (test)
      "cmb_a_path": test_a_path();
      default: $fatal(1, "cmb tb: unknown test %s", test);
    endcase

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
