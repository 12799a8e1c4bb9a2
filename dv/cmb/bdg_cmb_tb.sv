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
  longint b_mark_moved[$];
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
      foreach (b_mark_moved[k]) begin
        if (b_mark_moved[k] == instant) beat.mark = 0;
        if (b_mark_moved[k] + 1 == instant) beat.mark = 1;
      end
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
  // Pairs to the front ends against the input side's model
  // ---------------------------------------------------------------------------

  bdg_cmb_in_model in_model;
  bdg_cmb_pair pending[$];
  longint a_instant[$];
  int a_errors = 0;
  int b_errors = 0;
  int b_zero_errors = 0;
  longint pairs = 0;
  longint b_pairs = 0;
  real b_worst = 0.0;
  real b_tolerance = 2.0;
  bit check_b = 1;

  function automatic real distance(int seen, real wanted);
    real d = real'(seen) - wanted;
    return d < 0.0 ? -d : d;
  endfunction

  function automatic void check_pair(bdg_cmb_pair wanted);
    int  a_i = rail_i(fe_a_data);
    int  a_q = rail_q(fe_a_data);
    int  b_i = rail_i(fe_b_data);
    int  b_q = rail_q(fe_b_data);
    real error;
    check(wanted.out_clock == time_now, $sformatf(
          "pair of A beat %0d at T %0d, expected %0d", wanted.index, time_now, wanted.out_clock));
    if (a_i != wanted.a_re || a_q != wanted.a_im) begin
      a_errors++;
      check(
          0, $sformatf(
          "A beat %0d: A %0d,%0d expected %0d,%0d", wanted.index, a_i, a_q, wanted.a_re, wanted.a_im
          ));
    end else checks++;
    if (!check_b) return;
    if (!wanted.b_ok) begin
      if (fe_b_data != '0) begin
        b_zero_errors++;
        check(0, $sformatf("A beat %0d: B %0d,%0d where B has no samples", wanted.index, b_i, b_q));
      end else checks++;
      return;
    end
    b_pairs++;
    error = distance(b_i, wanted.b_re);
    if (distance(b_q, wanted.b_im) > error) error = distance(b_q, wanted.b_im);
    if (error > b_worst) b_worst = error;
    if (error > b_tolerance) begin
      b_errors++;
      check(0, $sformatf(
            "A beat %0d: B %0d,%0d expected %0.2f,%0.2f (tau %0d theta %0d)",
            wanted.index,
            b_i,
            b_q,
            wanted.b_re,
            wanted.b_im,
            wanted.tau,
            wanted.theta
            ));
    end else checks++;
  endfunction

  function automatic void check_pairs();
    while (in_model.pairs.size() > 0) pending.push_back(in_model.pairs.pop_front());
    if (fe_valid) begin
      pairs++;
      if (pending.size() == 0) check(0, "fe_valid without an A beat");
      else check_pair(pending.pop_front());
    end else if (pending.size() > 0 && pending[0].out_clock <= time_now) begin
      check(0, $sformatf("no pair for A beat %0d", pending[0].index));
      void'(pending.pop_front());
    end
  endfunction

  // Settings and window events reach the model in the clock the combiner sees them
  logic [CMB_DREF_W-1:0] d_ref_seen = '0;

  function automatic void follow_settings();
    in_model.set_enable(cmb_ctl.cfg.enable);
    if (cmb_ctl.cfg.d_ref != d_ref_seen) in_model.set_d_ref(int'(cmb_ctl.cfg.d_ref));
    d_ref_seen = cmb_ctl.cfg.d_ref;
    if (in_model.window_open && (fe_ctl.close || fe_ctl.open)) in_model.close_window();
    if (fe_ctl.open) in_model.open_window();
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked harness: ports, model and pair checks, then the next inputs
  // ---------------------------------------------------------------------------

  logic   rst_n_last = 1'b0;
  logic   rx_rst_n_last = 1'b0;
  longint first_clock_beats = 0;

  always @(posedge clk) begin
    bit a_take;
    bit b_take;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "cmb tb: watchdog after %0d clocks", cycle);
    check(s_axis_iq_tready === rx_rst_n && s_axis_iq_b_tready === rx_rst_n,
          "tready differs from rx_rst_n");
    if (!rst_n) begin
      in_model.full_reset();
      d_ref_seen = '0;
    end
    if (!rx_rst_n) in_model.rx_reset();
    if (rst_n && cmb_ctl.model_load) in_model.load(cmb_ctl.model);
    if (!rx_rst_n) begin
      pending.delete();
      a_instant.delete();
      check(fe_valid !== 1'b1, "fe_valid in receive reset");
    end else begin
      check_pairs();
      follow_settings();
      a_take = s_axis_iq_tvalid && s_axis_iq_tready;
      b_take = s_axis_iq_b_tvalid && s_axis_iq_b_tready;
      in_model.step(time_now, a_take, s_axis_iq_tdata, s_axis_iq_tuser, b_take, s_axis_iq_b_tdata,
                    s_axis_iq_b_tuser);
      follow_model_events();
      if (a_take) begin
        a_instant.push_back(a_port_instant);
        if (!rx_rst_n_last) first_clock_beats++;
      end
    end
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
    int              id;
    bdg_cmb_source_e profile_source;
    bit              enabled;
    bit              aligned;
    bit              locked;
    bdg_cmb_cfg_t    cfg;
    longint          open_cycle;
    longint          close_cycle;
    bit              reset;
    bdg_sample_t     out[$];
    bdg_sample_t     a[$];
    bdg_sample_t     b[$];
  } window_t;

  window_t windows[$];
  bdg_cmb_rec_t records[$];
  int record_ids[$];
  longint record_at[$];
  bdg_cmb_source_e run_source = CMB_SOURCE_A;
  int last_window = -1;

  function automatic int window_of(logic [BURST_ID_W-1:0] id);
    for (int w = windows.size() - 1; w >= 0; w--) if (windows[w].id == int'(id)) return w;
    return -1;
  endfunction

  always @(posedge clk) begin
    int w;
    if (rst_n && rx_rst_n) begin
      if (win_a.valid && win_a.in_win) begin
        w = window_of(win_a.burst_id);
        if (w >= 0) begin
          windows[w].a.push_back(win_a.sample);
          windows[w].b.push_back(win_b.sample);
        end
      end
      if (win.valid && win.in_win) begin
        w = window_of(win.burst_id);
        if (w >= 0) windows[w].out.push_back(win.sample);
      end
      if (rec.valid) begin
        records.push_back(rec.rec);
        record_ids.push_back(int'(rec.burst_id));
        record_at.push_back(cycle);
      end
      if (fe_ctl.start) run_source = fe_ctl.cmb_prof.source;
      if ((fe_ctl.close || fe_ctl.open) && last_window >= 0) begin
        windows[last_window].close_cycle = cycle;
        last_window = -1;
      end
      if (fe_ctl.open) begin
        window_t window;
        window.id = int'(fe_ctl.open_id);
        window.profile_source = run_source;
        window.enabled = cmb_ctl.cfg.enable;
        window.aligned = cmb_ctl.status.aligned;
        window.locked = cmb_ctl.status.locked;
        window.cfg = cmb_ctl.cfg;
        window.open_cycle = cycle;
        window.close_cycle = -1;
        window.reset = 0;
        windows.push_back(window);
        last_window = windows.size() - 1;
      end
    end else if (last_window >= 0) begin
      windows[last_window].reset = 1;
      last_window = -1;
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

  // Model events and B's alignment, in clocks of this testbench
  longint model_align_err_at[$];
  longint model_delay_err_at[$];
  longint model_aligned_at[$];
  longint model_unaligned_at[$];
  longint aligned_at[$];
  longint unaligned_at[$];
  bit model_aligned_last = 0;
  bit aligned_last = 0;

  function automatic void follow_model_events();
    while (in_model.events.size() > 0) begin
      bdg_cmb_event event_seen = in_model.events.pop_front();
      longint at = cycle - longint'(time_now - event_seen.clock);
      if (event_seen.align_err) model_align_err_at.push_back(at);
      if (event_seen.delay_err) model_delay_err_at.push_back(at);
    end
    if (in_model.aligned != model_aligned_last) begin
      if (in_model.aligned) model_aligned_at.push_back(cycle);
      else model_unaligned_at.push_back(cycle);
    end
    model_aligned_last = in_model.aligned;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cmb_ctl.status.aligned !== aligned_last) begin
      if (cmb_ctl.status.aligned) aligned_at.push_back(cycle);
      else unaligned_at.push_back(cycle);
      aligned_last = cmb_ctl.status.aligned;
    end
  end

  // Each event of the model seen from the design between low and high clocks later
  function automatic void match_times(longint wanted[$], longint seen[$], int low, int high,
                                      string what);
    check(seen.size() == wanted.size(), $sformatf(
          "%0d %s, expected %0d", seen.size(), what, wanted.size()));
    foreach (wanted[k]) begin
      if (k >= seen.size()) break;
      check(seen[k] - wanted[k] >= low && seen[k] - wanted[k] <= high, $sformatf(
            "%s %0d at clock %0d, expected %0d", what, k, seen[k], wanted[k]));
    end
  endfunction

  function automatic void clear_events();
    model_align_err_at.delete();
    model_delay_err_at.delete();
    model_aligned_at.delete();
    model_unaligned_at.delete();
    aligned_at.delete();
    unaligned_at.delete();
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

  task automatic open_window();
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
    open_window();
    wait_clocks(length);
    close_window(0);
  endtask

  task automatic set_enable(bit enable);
    cmb_ctl.cfg.enable <= enable;
    @(posedge clk);
  endtask

  task automatic write_dref(int value);
    cmb_ctl.cfg.d_ref <= 16'(value);
    @(posedge clk);
  endtask

  task automatic rx_reset(int clocks);
    rx_rst_n <= 1'b0;
    wait_clocks(clocks);
    rx_rst_n <= 1'b1;
  endtask

  // ctl's registers return to zero, and rx_rst_n stays low one clock after rst_n
  task automatic full_reset(int clocks);
    rst_n <= 1'b0;
    rx_rst_n <= 1'b0;
    cmb_ctl.cfg <= '0;
    cmb_ctl.model <= '0;
    cmb_ctl.model_load <= 1'b0;
    wait_clocks(clocks);
    rst_n <= 1'b1;
    @(posedge clk);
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

  // Output of a combined window
  function automatic bdg_sample_t combine(bdg_sample_t a, bdg_sample_t b, bdg_cmb_cfg_t cfg);
    bdg_sample_t sum;
    longint wa = longint'(cfg.w_a);
    longint wb = longint'(cfg.w_b);
    sum.i = SAMPLE_W'(sat((wa * a.i + wb * b.i + 16384) >>> 15, SAMPLE_W));
    sum.q = SAMPLE_W'(sat((wa * a.q + wb * b.q + 16384) >>> 15, SAMPLE_W));
    return sum;
  endfunction

  // Source a window must use, from its profile and the state at its open
  function automatic bdg_cmb_source_e window_source(window_t window, output bit fallback);
    fallback = 0;
    if (!window.enabled) begin
      fallback = window.profile_source != CMB_SOURCE_A;
      return CMB_SOURCE_A;
    end
    if (window.profile_source == CMB_SOURCE_SUM && !(window.aligned && window.locked)) begin
      fallback = 1;
      return CMB_SOURCE_A;
    end
    return window.profile_source;
  endfunction

  function automatic bit event_between(longint at[$], longint first, longint last);
    foreach (at[k]) if (at[k] >= first && at[k] <= last) return 1;
    return 0;
  endfunction

  int source_count[3] = '{0, 0, 0};
  int fallback_count = 0;

  // Every window that closed: its output from the source it must use, and its record
  function automatic void check_windows();
    int next_record = 0;
    int fallbacks = 0;
    foreach (windows[w]) begin
      bit fallback;
      bdg_cmb_source_e used = window_source(windows[w], fallback);
      string name = $sformatf("window %0d", windows[w].id);
      bdg_cmb_rec_t record;
      if (windows[w].reset) continue;
      fallbacks += int'(fallback);
      source_count[int'(used)]++;
      if (next_record >= records.size()) begin
        check(0, $sformatf("%s has no record", name));
        continue;
      end
      record = records[next_record];
      check(record_ids[next_record] == windows[w].id, $sformatf(
            "record %0d has burst id %0d, expected %0d",
            next_record,
            record_ids[next_record],
            windows[w].id
            ));
      next_record++;
      check(record.enabled == windows[w].enabled, $sformatf("%s record: enabled", name));
      check(record.source == used, $sformatf(
            "%s record: source %0d, expected %0d", name, record.source, used));
      check(record.locked == windows[w].locked, $sformatf("%s record: locked", name));
      check(record.fallback == fallback, $sformatf(
            "%s record: fallback %0d, expected %0d", name, record.fallback, fallback));
      check(record.align_err == event_between(
            align_err_at, windows[w].open_cycle, windows[w].close_cycle), $sformatf(
            "%s record: alignment error %0d", name, record.align_err));
      check(record.delay_err == event_between(
            delay_err_at, windows[w].open_cycle, windows[w].close_cycle), $sformatf(
            "%s record: delay error %0d", name, record.delay_err));
      check(windows[w].out.size() > 0, $sformatf("%s has no output", name));
      case (used)
        CMB_SOURCE_A: void'(same_samples(windows[w].out, windows[w].a, {name, " from A"}));
        CMB_SOURCE_B: void'(same_samples(windows[w].out, windows[w].b, {name, " from B"}));
        default: begin
          bdg_sample_t sum[$];
          foreach (windows[w].a[n])
          sum.push_back(combine(windows[w].a[n], windows[w].b[n], windows[w].cfg));
          void'(same_samples(windows[w].out, sum, {name, " combined"}));
        end
      endcase
    end
    check(next_record == records.size(), $sformatf(
          "%0d records for %0d windows", records.size(), next_record));
    check(fallback_at.size() == fallbacks, $sformatf(
          "%0d fallback events, expected %0d", fallback_at.size(), fallbacks));
    fallback_count += fallbacks;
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
    open_window();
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
    check_windows();
    check(a_errors == 0, $sformatf("%0d A samples differ", a_errors));
    check(pairs > 1000, $sformatf("only %0d pairs", pairs));
  endtask

  // Instant of the next mark at least ahead instants on
  function automatic longint next_mark(longint ahead);
    longint n = instant + ahead;
    return n + (mark_period - n % mark_period) % mark_period;
  endfunction

  task automatic wait_instants(longint count);
    longint last = instant + count;
    while (instant < last) @(posedge clk);
  endtask

  task automatic test_align();
    source.random_data = 1;
    traffic = 1;
    rate_percent = 40;
    mark_period = 100;
    delay_a = 0;
    delay_b = 30;
    hold_b = 25;
    wait_instants(150);
    set_enable(1);
    // B behind A by about 30 clocks aligns at the first mark pair
    wait_instants(250);
    check(cmb_ctl.status.aligned === 1'b1, "B not aligned after two mark pairs");
    run_window(CMB_SOURCE_B, 500);
    // A B mark one sample late
    b_mark_moved.push_back(next_mark(20));
    wait_instants(250);
    check(cmb_ctl.status.aligned === 1'b1, "B not realigned after a bad mark");
    // B drops three samples, so its next mark lands on another index
    b_skip = 3;
    wait_instants(250);
    // B sends 70 extra beats and runs out of reach of A
    b_extra = 70;
    wait_instants(250);
    // B stops for 100 samples
    b_on = 0;
    wait_instants(100);
    b_on = 1;
    wait_instants(250);
    check(cmb_ctl.status.aligned === 1'b1, "B not realigned after a pause");
    // B ahead of A, realigned after a disable and enable in mid-window
    delay_a = 45;
    delay_b = 0;
    start_run(CMB_SOURCE_B);
    wait_clocks(80);
    open_window();
    wait_clocks(100);
    set_enable(0);
    wait_clocks(100);
    set_enable(1);
    wait_clocks(200);
    close_window(0);
    wait_instants(250);
    check(cmb_ctl.status.aligned === 1'b1, "B not aligned ahead of A");
    run_window(CMB_SOURCE_B, 500);
    traffic = 0;
    wait_clocks(300);
    check_windows();
    check(in_model.align_errors == 4, $sformatf(
          "the stimulus made %0d alignment errors, expected 4", in_model.align_errors));
    match_times(model_align_err_at, align_err_at, 0, 4, "alignment errors");
    match_times(model_aligned_at, aligned_at, 0, 4, "alignments");
    match_times(model_unaligned_at, unaligned_at, 0, 4, "losses of alignment");
    check(b_pairs > 2000, $sformatf("only %0d pairs with B", b_pairs));
    $display("cmb align: %0d pairs, %0d with B, worst B error %0.2f", pairs, b_pairs, b_worst);
  endtask

  // ---------------------------------------------------------------------------
  // Delay and fringe models
  // ---------------------------------------------------------------------------

  // A model set from tau in input samples, its rate per clock, theta in cycles and the
  // fringe in cycles per clock, with its epoch at the present time
  function automatic bdg_cmb_model_t make_model(real tau, real tau_rate, real theta, real fringe);
    bdg_cmb_model_t model;
    model.tau0 = CMB_TAU_W'($rtoi($floor(tau * 65536.0 + 0.5)));
    model.tau_rate = CMB_RATE_W'($rtoi($floor(tau_rate * 281474976710656.0 + 0.5)));
    model.theta0 = CMB_THETA_W'(longint'($floor((theta - $floor(theta)) * 4294967296.0)));
    model.fringe = CMB_RATE_W'($rtoi($floor(fringe * 281474976710656.0 + 0.5)));
    model.t0 = time_now;
    return model;
  endfunction

  // As ctl does it: the pulse at once between windows, else in the clock of the close
  task automatic load_model(bdg_cmb_model_t model);
    while (in_model.window_open && !(fe_ctl.close || fe_ctl.open)) @(posedge clk);
    cmb_ctl.model <= model;
    cmb_ctl.model_load <= 1'b1;
    @(posedge clk);
    cmb_ctl.model_load <= 1'b0;
  endtask

  // Effective tau and theta on the status port against the model with frozen loops
  int status_errors = 0;
  bit check_status = 0;

  always @(posedge clk) begin
    if (rst_n && rx_rst_n && check_status) begin
      logic signed [31:0] tau = in_model.tau_at(time_now);
      logic [31:0] theta = in_model.theta_at(time_now);
      if (cmb_ctl.status.tau !== tau || cmb_ctl.status.theta !== theta) begin
        status_errors++;
        check(0, $sformatf(
              "status tau %0d theta %0d, model %0d %0d",
              cmb_ctl.status.tau,
              cmb_ctl.status.theta,
              tau,
              theta
              ));
      end else checks++;
    end
  end

  task automatic test_model();
    bdg_cmb_model_t model;
    source.random_data = 1;
    traffic = 1;
    rate_percent = 40;
    mark_period = 100;
    delay_b = 20;
    write_dref(200);
    set_enable(1);
    wait_instants(250);
    check_status = 1;
    // Models read back each clock, loaded between windows and while one is open
    load_model(make_model(3.25, 2.0e-6, 0.3, 3.0e-6));
    run_window(CMB_SOURCE_B, 400);
    load_model(make_model(-7.5, -1.5e-6, 0.9, -4.0e-6));
    wait_clocks(200);
    start_run(CMB_SOURCE_B);
    wait_clocks(80);
    open_window();
    wait_clocks(100);
    // Registers written while the window is open reach the pulse at its close
    fork
      load_model(make_model(11.0, 0.0, 0.5, 0.0));
      begin
        wait_clocks(150);
        close_window(0);
      end
    join
    wait_clocks(300);
    // tau beyond both ends of the line
    load_model(make_model(250.0, 0.0, 0.1, 0.0));
    run_window(CMB_SOURCE_B, 200);
    load_model(make_model(-real'(LINE_SAMPLES), 0.0, 0.7, 0.0));
    run_window(CMB_SOURCE_B, 200);
    load_model(make_model(0.0, 0.0, 0.0, 0.0));
    wait_clocks(200);
    traffic = 0;
    wait_clocks(300);
    check_windows();
    check(in_model.delay_errors > 0, "the stimulus made no delay error");
    match_times(model_delay_err_at, delay_err_at, 0, 4, "delay errors");
    check(status_errors == 0, $sformatf("%0d status mismatches", status_errors));
    $display("cmb model: %0d pairs, %0d with B, worst B error %0.2f, %0d delay errors", pairs,
             b_pairs, b_worst, in_model.delay_errors);
  endtask

  // Farrow and rotator: random B, fractional delays and phases over several model sets
  task automatic test_farrow();
    source.random_data = 1;
    traffic = 1;
    rate_percent = 45;
    mark_period = 100;
    delay_b = 10;
    write_dref(40);
    set_enable(1);
    wait_instants(250);
    for (int k = 0; k < 8; k++) begin
      real tau = rng.uniform_range(-30.0, 30.0);
      load_model(
          make_model(
          tau, rng.uniform_range(-7.0e-6, 7.0e-6), rng.uniform(), rng.uniform_range(-7.0e-6, 7.0e-6)
          ));
      wait_clocks(400);
    end
    traffic = 0;
    wait_clocks(100);
    check(b_pairs > 1000, $sformatf("only %0d pairs with B", b_pairs));
    check(in_model.delay_errors == 0, "delay error inside the line");
    $display("cmb farrow: %0d pairs, %0d with B, worst B error %0.2f", pairs, b_pairs, b_worst);
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // Beats on both ports in every clock around a release
  int rate_saved;

  task automatic dense_traffic(bit on);
    if (on) begin
      rate_saved   = rate_percent;
      rate_percent = 100;
      hold_a       = 0;
      wait_clocks(2);
    end else begin
      wait_clocks(2);
      rate_percent = rate_saved;
    end
  endtask

  task automatic test_reset();
    bdg_cmb_cfg_t cfg;
    longint beats_before;
    source.random_data = 1;
    traffic = 1;
    rate_percent = 40;
    mark_period = 100;
    delay_b = 25;
    write_dref(30);
    set_enable(1);
    wait_instants(250);
    load_model(make_model(2.5, 1.0e-6, 0.25, 2.0e-6));
    check_status = 1;

    // Receive reset in a window, released with beats in its first clock
    start_run(CMB_SOURCE_B);
    wait_clocks(80);
    open_window();
    wait_clocks(200);
    beats_before = first_clock_beats;
    rx_rst_n <= 1'b0;
    wait_clocks(RX_RESET_CYCLES - 2);
    dense_traffic(1);
    rx_rst_n <= 1'b1;
    dense_traffic(0);
    check(first_clock_beats == beats_before + 1,
          "no A beat taken in the first clock after rx_rst_n");
    check(cmb_ctl.status.aligned === 1'b0, "B aligned after a receive reset");
    wait_instants(250);
    check(cmb_ctl.status.aligned === 1'b1, "B not realigned after a receive reset");
    run_window(CMB_SOURCE_B, 300);

    // Full reset in mid-traffic, with settings and a model load in the first clock after it
    cfg = cmb_ctl.cfg;
    rst_n <= 1'b0;
    rx_rst_n <= 1'b0;
    cmb_ctl.cfg <= '0;
    cmb_ctl.model <= '0;
    check_status = 0;
    wait_clocks(2);
    dense_traffic(1);
    beats_before = first_clock_beats;
    rst_n <= 1'b1;
    cmb_ctl.cfg <= cfg;
    cmb_ctl.model <= make_model(-1.75, 0.0, 0.6, -1.0e-6);
    cmb_ctl.model_load <= 1'b1;
    @(posedge clk);
    cmb_ctl.model_load <= 1'b0;
    rx_rst_n <= 1'b1;
    check_status = 1;
    dense_traffic(0);
    check(first_clock_beats == beats_before + 1, "no A beat taken in the first clock after reset");
    wait_instants(250);
    check(cmb_ctl.status.aligned === 1'b1, "B not aligned after a full reset");
    run_window(CMB_SOURCE_B, 300);
    traffic = 0;
    wait_clocks(300);
    check_windows();
    check(status_errors == 0, $sformatf("%0d status mismatches", status_errors));
    $display("cmb reset: %0d pairs, %0d with B, worst B error %0.2f", pairs, b_pairs, b_worst);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "cmb_a_path";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(longint'(seed));
    source = new(rng);
    in_model = new(LINE_SAMPLES);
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
      "cmb_align": test_align();
      "cmb_model": test_model();
      "cmb_farrow": test_farrow();
      "cmb_reset": test_reset();
      default: $fatal(1, "cmb tb: unknown test %s", test);
    endcase

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
