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
  bdg_fe_ctl_if fe_ctl_fe ();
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
      .fe_ctl_fe         (fe_ctl_fe),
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
      .ctl             (fe_ctl_fe),
      .win             (win_a)
  );

  bdg_fe u_fe_b (
      .clk             (clk),
      .rst_n           (rx_rst_n),
      .s_axis_iq_tvalid(fe_valid),
      .s_axis_iq_tready(fe_b_ready),
      .s_axis_iq_tdata (fe_b_data),
      .ctl             (fe_ctl_fe),
      .win             (win_b)
  );

  // ---------------------------------------------------------------------------
  // Checks and common state
  // ---------------------------------------------------------------------------

  string test;
  int seed;
  int checks = 0;
  int errors = 0;
  int error_limit = 40;
  bit trace = 0;
  longint cycle = 0;
  logic rst_n_last = 1'b0;
  logic rx_rst_n_last = 1'b0;
  longint first_clock_beats = 0;
  bdg_rng rng;
  cmb_source source;
  cmb_block_ref blocks;

  // ctl's view of the window, and a model load waiting for its close
  bit ctl_window = 0;
  bit load_pending = 0;
  bdg_cmb_model_t load_set;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= error_limit) $error("cmb tb at clock %0d: %s", cycle, what);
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
  int instant_period = 0;
  int hold_a = 0;
  int hold_b = 25;
  int delay_a = 0;
  int delay_b = 0;
  int mark_period = 200;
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
    beat.mark = instant % mark_period == 0;
    queue_a.push_back(beat);
    if (b_on && b_skip > 0) begin
      b_skip--;
    end else if (b_on) begin
      beat.due  = cycle + delay_b;
      beat.data = source.sample_b(instant, true_tau, turn - $floor(turn));
      beat.mark = instant % mark_period == 0;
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

  function automatic void drive_ports();
    if (port_ready(queue_a, hold_a)) begin
      s_axis_iq_tvalid <= 1'b1;
      s_axis_iq_tdata  <= queue_a[0].data;
      s_axis_iq_tuser  <= queue_a[0].mark;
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
      void'(queue_b.pop_front());
    end else begin
      s_axis_iq_b_tvalid <= 1'b0;
      s_axis_iq_b_tdata  <= 32'(rng.next());
      s_axis_iq_b_tuser  <= 1'(rng.next());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Window events: the front ends get control's, CMB_LATENCY clocks later
  // ---------------------------------------------------------------------------

  typedef struct {
    bit            start;
    bit            open;
    logic [7:0]    open_id;
    bit            close;
    bit            close_cut;
    bdg_fe_prof_t  prof;
    bdg_cmb_prof_t cmb_prof;
    logic [31:0]   doppler;
    logic [31:0]   doppler_rate;
  } fe_event_t;

  fe_event_t event_pipe[$];
  fe_event_t fe_now;
  int event_errors = 0;

  function automatic void delay_events();
    fe_event_t incoming;
    incoming.start = fe_ctl.start;
    incoming.open = fe_ctl.open;
    incoming.open_id = fe_ctl.open_id;
    incoming.close = fe_ctl.close;
    incoming.close_cut = fe_ctl.close_cut;
    incoming.prof = fe_ctl.prof;
    incoming.cmb_prof = fe_ctl.cmb_prof;
    incoming.doppler = fe_ctl.doppler;
    incoming.doppler_rate = fe_ctl.doppler_rate;
    event_pipe.push_back(incoming);
    fe_now = '{default: '0};
    if (event_pipe.size() > CMB_LATENCY) fe_now = event_pipe.pop_front();
    if (fe_ctl_fe.start !== fe_now.start || fe_ctl_fe.open !== fe_now.open ||
        fe_ctl_fe.close !== fe_now.close || fe_ctl_fe.close_cut !== fe_now.close_cut ||
        (fe_now.open && fe_ctl_fe.open_id !== fe_now.open_id) || (fe_now.start && (
        fe_ctl_fe.prof !== fe_now.prof || fe_ctl_fe.cmb_prof !== fe_now.cmb_prof ||
        fe_ctl_fe.doppler !== fe_now.doppler || fe_ctl_fe.doppler_rate !== fe_now.doppler_rate))) begin
      event_errors++;
      check(0, $sformatf(
            "fe_ctl_fe start %b open %b close %b cut %b, expected %b %b %b %b (or its settings)",
            fe_ctl_fe.start,
            fe_ctl_fe.open,
            fe_ctl_fe.close,
            fe_ctl_fe.close_cut,
            fe_now.start,
            fe_now.open,
            fe_now.close,
            fe_now.close_cut
            ));
    end else checks++;
  endfunction

  // ---------------------------------------------------------------------------
  // Input side against its exact reference, clock by clock
  // ---------------------------------------------------------------------------

  cmb_in_exact ref_in;
  int a_errors = 0;
  int b_errors = 0;
  longint pairs = 0;
  longint b_pairs = 0;
  longint clamped_pairs = 0;
  bit check_b = 1;
  bit check_status = 1;
  bit loops_frozen = 1;
  int status_errors = 0;
  int align_err_count = 0;
  int delay_err_count = 0;

  function automatic void check_pair();
    logic [31:0] a_want = ref_in.pair_a.pop_front();
    logic [31:0] b_want = ref_in.pair_b.pop_front();
    longint index = ref_in.pair_index.pop_front();
    bit clamped = ref_in.pair_clamped.pop_front();
    bit blind = ref_in.pair_blind.pop_front();
    void'(ref_in.pair_due.pop_front());
    pairs++;
    if (fe_a_data !== a_want) begin
      a_errors++;
      check(0, $sformatf(
            "A beat %0d: A %0d,%0d expected %0d,%0d",
            index,
            rail_i(
                fe_a_data
            ),
            rail_q(
                fe_a_data
            ),
            rail_i(
                a_want
            ),
            rail_q(
                a_want
            )
            ));
    end else checks++;
    if (!check_b || blind) return;
    if (b_want != '0) b_pairs++;
    if (clamped) clamped_pairs++;
    if (fe_b_data !== b_want) begin
      b_errors++;
      check(0, $sformatf(
            "A beat %0d: B %0d,%0d expected %0d,%0d",
            index,
            rail_i(
                fe_b_data
            ),
            rail_q(
                fe_b_data
            ),
            rail_i(
                b_want
            ),
            rail_q(
                b_want
            )
            ));
    end else checks++;
  endfunction

  function automatic void check_pairs();
    if (fe_valid) begin
      if (ref_in.pair_due.size() == 0) check(0, "fe_valid without an A beat");
      else begin
        check(ref_in.pair_due[0] == longint'(time_now), $sformatf(
              "pair of A beat %0d at T %0d, expected %0d",
              ref_in.pair_index[0],
              time_now,
              ref_in.pair_due[0]
              ));
        check_pair();
      end
    end else if (ref_in.pair_due.size() > 0 && ref_in.pair_due[0] <= longint'(time_now)) begin
      check(0, $sformatf("no pair for A beat %0d", ref_in.pair_index[0]));
      check_pair();
    end
  endfunction

  // Pulses, alignment and effective values of the clock just stepped
  function automatic void check_state();
    align_err_count += int'(ref_in.align_err);
    delay_err_count += int'(ref_in.delay_err);
    check(cmb_ctl.evt.align_err === ref_in.align_err, $sformatf(
          "evt.align_err %b, expected %b (%s)",
          cmb_ctl.evt.align_err,
          ref_in.align_err,
          ref_in.last_error
          ));
    check(cmb_ctl.evt.delay_err === ref_in.delay_err, $sformatf(
          "evt.delay_err %b, expected %b", cmb_ctl.evt.delay_err, ref_in.delay_err));
    check(cmb_ctl.status.aligned === ref_in.aligned_now, $sformatf(
          "status.aligned %b, expected %b", cmb_ctl.status.aligned, ref_in.aligned_now));
    if (check_status && loops_frozen) begin
      if (cmb_ctl.status.tau !== ref_in.loop_tau() || cmb_ctl.status.theta !== ref_in.loop_theta()
          || cmb_ctl.status.freq_corr !== '0) begin
        status_errors++;
        check(0, $sformatf(
              "status tau %0d theta %0d freq_corr %0d, expected %0d %0d 0",
              cmb_ctl.status.tau,
              cmb_ctl.status.theta,
              cmb_ctl.status.freq_corr,
              ref_in.loop_tau(),
              ref_in.loop_theta()
              ));
      end else checks++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Back end: the output link, fallback pulses and records, clock by clock
  // ---------------------------------------------------------------------------

  localparam int BE_LATENCY = 3;

  typedef struct {
    logic                valid;
    bdg_sample_t sample;
    logic                sow;
    logic                in_win;
    logic [7:0]          burst_id;
    logic                eow;
    logic                cut;
  } link_t;

  typedef struct {
    int              id;
    bdg_cmb_source_e profile_source;
    bdg_cmb_source_e used;
    bit              fallback;
    bit              enabled;
    bit              aligned;
    bit              locked;
    longint          open_cycle;
    longint          close_cycle;
    bdg_cmb_rec_t    record;
    int              samples;
  } window_t;

  window_t windows[$];
  window_t open_windows[$];
  window_t closed[$];
  link_t link_wanted[$];
  bdg_cmb_source_e run_source = CMB_SOURCE_A;
  logic [CMB_DECIM_W-1:0] run_decim = '0;
  logic [CMB_SCALE_W-1:0] run_scale = '0;
  bdg_cmb_source_e link_source = CMB_SOURCE_A;
  bit window_live = 0;
  bit fallback_next = 0;
  int link_errors = 0;
  int record_errors = 0;
  int source_count[3] = '{0, 0, 0};
  int fallback_count = 0;

  // Output of a combined pair
  int saturated_sums = 0;

  function automatic bdg_sample_t combine(bdg_sample_t a, bdg_sample_t b);
    bdg_sample_t sum;
    longint wa = longint'(cmb_ctl.cfg.w_a);
    longint wb = longint'(cmb_ctl.cfg.w_b);
    longint raw_i = (wa * a.i + wb * b.i + 16384) >>> 15;
    longint raw_q = (wa * a.q + wb * b.q + 16384) >>> 15;
    sum.i = SAMPLE_W'(sat(raw_i, SAMPLE_W));
    sum.q = SAMPLE_W'(sat(raw_q, SAMPLE_W));
    if (raw_i != longint'(sum.i) || raw_q != longint'(sum.q)) saturated_sums++;
    return sum;
  endfunction

  function automatic void decide(ref window_t window);
    window.fallback = 0;
    window.used = window.profile_source;
    if (window.profile_source == bdg_cmb_source_e'(2'd3)) window.used = CMB_SOURCE_A;
    else if (!window.enabled) begin
      window.used = CMB_SOURCE_A;
      window.fallback = window.profile_source != CMB_SOURCE_A;
    end else if (window.profile_source == CMB_SOURCE_SUM && !(window.aligned && window.locked)) begin
      window.used = CMB_SOURCE_A;
      window.fallback = 1;
    end
  endfunction

  function automatic void check_link();
    link_t now;
    link_t wanted;
    now.valid = win_a.valid;
    now.sample = win_a.sample;
    now.sow = win_a.sow;
    now.in_win = win_a.in_win;
    now.burst_id = win_a.burst_id;
    now.eow = win_a.eow;
    now.cut = win_a.cut;
    if (win_a.valid && win_a.in_win) begin
      if (link_source == CMB_SOURCE_B) now.sample = win_b.sample;
      if (link_source == CMB_SOURCE_SUM) now.sample = combine(win_a.sample, win_b.sample);
      if (window_live) open_windows[0].samples++;
    end
    link_wanted.push_back(now);
    if (link_wanted.size() <= BE_LATENCY) return;
    wanted = link_wanted.pop_front();
    if (win.valid !== wanted.valid || win.eow !== wanted.eow ||
        (wanted.eow && win.cut !== wanted.cut) || (wanted.valid && (win.sample !== wanted.sample ||
        win.sow !== wanted.sow || win.in_win !== wanted.in_win ||
        (wanted.in_win && win.burst_id !== wanted.burst_id)))) begin
      link_errors++;
      check(0, $sformatf(
            "win valid %b sample %0d,%0d sow %b in_win %b id %0d eow %b, expected %b %0d,%0d %b %b %0d %b",
            win.valid,
            win.sample.i,
            win.sample.q,
            win.sow,
            win.in_win,
            win.burst_id,
            win.eow,
            wanted.valid,
            wanted.sample.i,
            wanted.sample.q,
            wanted.sow,
            wanted.in_win,
            wanted.burst_id,
            wanted.eow
            ));
    end else checks++;
  endfunction

  function automatic void check_record();
    window_t wanted;
    if (!rec.valid) begin
      if (closed.size() > 0 && closed[0].close_cycle + 1 < cycle) begin
        check(0, $sformatf("no record for window %0d", closed[0].id));
        void'(closed.pop_front());
      end
      return;
    end
    if (closed.size() == 0) begin
      check(0, $sformatf("record of burst %0d with no window closed", rec.burst_id));
      return;
    end
    wanted = closed.pop_front();
    check(
        wanted.close_cycle + 1 == cycle, $sformatf(
        "record of window %0d in clock %0d, expected %0d", wanted.id, cycle, wanted.close_cycle + 1
        ));
    if (rec.burst_id !== 8'(wanted.id) || rec.rec !== wanted.record) begin
      record_errors++;
      check(0, $sformatf(
            "record of window %0d: id %0d %p, expected %p",
            wanted.id,
            rec.burst_id,
            rec.rec,
            wanted.record
            ));
    end else checks++;
  endfunction

  // Window events of this clock, after the link and record checks
  function automatic void follow_windows();
    bit ending = window_live && (fe_now.close || fe_now.close_cut || fe_now.open);
    check(cmb_ctl.evt.fallback === fallback_next, $sformatf(
          "evt.fallback %b, expected %b", cmb_ctl.evt.fallback, fallback_next));
    fallback_next = 0;
    if (window_live) begin
      open_windows[0].record.align_err |= ref_in.align_err;
      open_windows[0].record.delay_err |= ref_in.delay_err;
    end
    if (fe_now.start) begin
      run_source = fe_now.cmb_prof.source;
      run_decim  = fe_now.cmb_prof.decim;
      run_scale  = fe_now.cmb_prof.freq_scale;
    end
    if (ending) begin
      window_t window = open_windows.pop_front();
      window.close_cycle  = cycle;
      window.record.tau   = loops_frozen ? ref_in.loop_tau() : cmb_ctl.status.tau;
      window.record.theta = loops_frozen ? ref_in.loop_theta() : cmb_ctl.status.theta;
      closed.push_back(window);
      windows.push_back(window);
      window_live = 0;
    end
    if (fe_now.open) begin
      window_t window;
      window.id = int'(fe_now.open_id);
      blocks.decim = int'(run_decim);
      blocks.freq_scale = int'(run_scale);
      window.profile_source = run_source;
      window.enabled = cmb_ctl.cfg.enable;
      window.aligned = ref_in.aligned_now;
      window.locked = cmb_ctl.status.locked;
      window.open_cycle = cycle;
      window.close_cycle = -1;
      window.samples = 0;
      decide(window);
      window.record = '0;
      window.record.enabled = window.enabled;
      window.record.source = window.used;
      window.record.locked = window.locked;
      window.record.aligned = window.aligned;
      window.record.fallback = window.fallback;
      open_windows.push_back(window);
      window_live   = 1;
      link_source   = window.used;
      fallback_next = window.fallback;
      source_count[int'(window.used)]++;
      fallback_count += int'(window.fallback);
    end
  endfunction

  function automatic void reset_back_end();
    open_windows.delete();
    closed.delete();
    link_wanted.delete();
    window_live   = 0;
    fallback_next = 0;
  endfunction

  // Corrections learnt from the status while the loops run: freq_corr and the low bits of
  // phase_corr of recent clocks, and how long ago the corrections were last cleared
  bit learn_on = 0;
  logic signed [31:0] freq_seen[$];
  longint low_seen[$];
  longint cleared_ago = 100;
  bit cleared_last = 1;

  function automatic void follow_corrections();
    longint low = low_seen.size() > 0 ? low_seen[$] : 0;
    logic signed [31:0] freq = freq_seen.size() > 0 ? freq_seen[$] : 0;
    // Low bits of phase_corr in this clock, from those of the clock before
    if (cleared_last) cleared_ago = 0;
    low = cleared_last ? 0 : (low + longint'(freq)) & 65535;
    cleared_last = cmb_ctl.model_load || !rx_rst_n;
    freq_seen.push_back(cmb_ctl.status.freq_corr);
    low_seen.push_back(low);
    if (freq_seen.size() > 9) begin
      void'(freq_seen.pop_front());
      void'(low_seen.pop_front());
    end
    // The six clocks after a clearing read corrections from before it, which the
    // status shows only in part, and learning needs seven clocks of cleared history
    if (learn_on && cleared_ago == 0)
      for (int k = 0; k < 6; k++) ref_in.blind_at.push_back(longint'(time_now) + k);
    if (learn_on && cleared_ago >= 7 && freq_seen.size() == 9)
      ref_in.learn(time_now, cmb_ctl.status.tau, cmb_ctl.status.theta, freq_seen[1], low_seen[1]);
    cleared_ago++;
  endfunction

  // Loop steps due, checked once the status shows them
  typedef struct {
    longint at;
    longint tau_step;
    real    tau_tol;
    longint theta_step;
    real    theta_tol;
    longint freq_step;
    real    freq_tol;
  } step_t;

  step_t steps_due[$];

  // ---------------------------------------------------------------------------
  // Blocks and the lock state
  // ---------------------------------------------------------------------------

  bit check_lock = 0;
  bit check_block_timing = 0;
  bit check_steps_on = 0;
  bdg_cmb_cfg_t cfg_history[$];
  longint unlock_due[$];
  int lock_errors = 0;
  int block_errors = 0;
  logic [31:0] blocks_seen = '0;

  // Loop link, read inside the combiner: an update in the clock of every block with signal
  // that is not cancelled, with its steps within the page's bounds, and no update in any
  // other clock. A block without signal may send zero steps instead of none.
  bit check_loop_link = 0;
  int loop_updates = 0;
  int loop_errors = 0;

  function automatic void follow_loop_link(bit due, bit cancelled);
    step_t wanted;
    longint tau_step = longint'(dut.loop.tau_step);
    longint theta_step = longint'(dut.loop.theta_step);
    longint freq_step = longint'(dut.loop.freq_step);
    bit zero = tau_step == 0 && theta_step == 0 && freq_step == 0;
    if (!due || !blocks.last.signal) begin
      if (dut.loop.update === 1'b0 || (due && dut.loop.update === 1'b1 && zero)) checks++;
      else begin
        loop_errors++;
        check(0, $sformatf(
              "loop.update %b with steps %0d %0d %0d, expected none%s",
              dut.loop.update,
              tau_step,
              theta_step,
              freq_step,
              cancelled ? " (the block of this clock is cancelled)" : ""
              ));
      end
      return;
    end
    wanted = steps_due[$];
    loop_updates++;
    if (dut.loop.update !== 1'b1 || real'(tau_step - wanted.tau_step) > wanted.tau_tol ||
        real'(wanted.tau_step - tau_step) > wanted.tau_tol ||
        real'(theta_step - wanted.theta_step) > wanted.theta_tol ||
        real'(wanted.theta_step - theta_step) > wanted.theta_tol ||
        real'(freq_step - wanted.freq_step) > wanted.freq_tol ||
        real'(wanted.freq_step - freq_step) > wanted.freq_tol) begin
      loop_errors++;
      check(0, $sformatf(
            "loop.update %b with steps %0d %0d %0d, expected 1 with %0d %0d %0d",
            dut.loop.update,
            tau_step,
            theta_step,
            freq_step,
            wanted.tau_step,
            wanted.theta_step,
            wanted.freq_step
            ));
    end else checks++;
  endfunction

  // Pairs of this clock into the reference blocks, after the input side's step; then the
  // update of this clock, which status.blocks and the lock events must show in the same clock
  function automatic void follow_blocks();
    bit counted = win_a.valid && win_a.in_win && cmb_ctl.cfg.enable && ref_in.aligned_now;
    bit updated;
    bit moved = cmb_ctl.status.blocks !== blocks_seen;
    if (win_a.eow || cmb_ctl.model_load || (win_a.valid && win_a.in_win && !counted))
      blocks.discard();
    blocks.cancel(cycle, cmb_ctl.model_load, cmb_ctl.cfg.enable);
    if ((cmb_ctl.model_load || !cmb_ctl.cfg.enable) && blocks.clear_lock())
      unlock_due.push_back(cycle);
    if (counted && blocks.enter(cycle))
      blocks.pair(int'(win_a.sample.i), int'(win_a.sample.q), int'(win_b.sample.i),
                  int'(win_b.sample.q), cmb_ctl.cfg, cycle);
    updated = blocks.update(cycle, cfg_history[0], cfg_history[cfg_history.size()-2]);
    if (updated && !blocks.last.cancelled) ref_in.blind_at.push_back(longint'(time_now) + 7);
    // A block without signal must leave every correction where it is
    if (updated && check_steps_on && !blocks.last.cancelled) begin
      if (blocks.last.signal) expect_steps(blocks.last, cfg_history[0]);
      else steps_due.push_back('{cycle, 0, 0.0, 0, 0.0, 0, 0.0});
    end
    if (check_loop_link && check_steps_on)
      follow_loop_link(updated && !blocks.last.cancelled, updated && blocks.last.cancelled);
    if (!check_block_timing) begin
      blocks_seen = cmb_ctl.status.blocks;
      return;
    end
    if (trace && (moved || updated || cmb_ctl.model_load))
      $display(
          "clock %0d: blocks moved %b update %b load %b pending %0d next at %0d lost %0d dropped %0d",
          cycle,
          moved,
          updated,
          cmb_ctl.model_load,
          blocks.pending.size(),
          blocks.pending.size() > 0 ? blocks.pending[0].update_at : -1,
          blocks.lost,
          blocks.dropped
      );
    blocks_seen = cmb_ctl.status.blocks;
    if (updated != moved) begin
      block_errors++;
      check(0, $sformatf(
            "status.blocks %s in this clock, expected %s",
            moved ? "moved" : "held",
            updated ? "an update" : "none"
            ));
    end
    if (updated && (cmb_ctl.status.r0_i !== 32'(blocks.last.r0_i) ||
        cmb_ctl.status.r0_q !== 32'(blocks.last.r0_q) ||
        cmb_ctl.status.power_a !== 32'(blocks.last.power_a) ||
        cmb_ctl.status.power_b !== 32'(blocks.last.power_b))) begin
      block_errors++;
      check(0, $sformatf(
            "block status r0 %0d,%0d powers %0d %0d, expected %0d,%0d %0d %0d",
            cmb_ctl.status.r0_i,
            cmb_ctl.status.r0_q,
            cmb_ctl.status.power_a,
            cmb_ctl.status.power_b,
            blocks.last.r0_i,
            blocks.last.r0_q,
            blocks.last.power_a,
            blocks.last.power_b
            ));
    end
    if (!check_lock) return;
    if (cmb_ctl.evt.lock !== blocks.lock_now) begin
      lock_errors++;
      check(0, $sformatf("evt.lock %b, expected %b", cmb_ctl.evt.lock, blocks.lock_now));
    end
    if (cmb_ctl.status.locked !== blocks.locked && !(unlock_due.size() > 0)) begin
      lock_errors++;
      check(0, $sformatf("status.locked %b, expected %b", cmb_ctl.status.locked, blocks.locked));
    end
    // A load or a disable unlocks without a block; the page gives no clock, so two are allowed
    if (cmb_ctl.evt.unlock === 1'b1 && !blocks.unlock_now) begin
      if (unlock_due.size() > 0 && cycle - unlock_due[0] <= 2) void'(unlock_due.pop_front());
      else begin
        lock_errors++;
        check(0, "evt.unlock with no block or load to cause it");
      end
    end else if (cmb_ctl.evt.unlock !== 1'b1 && blocks.unlock_now) begin
      lock_errors++;
      check(0, "no evt.unlock in the clock of the block's update");
    end
    if (unlock_due.size() > 0 && cycle - unlock_due[0] > 2) begin
      lock_errors++;
      check(0, $sformatf("no evt.unlock after the load or disable in clock %0d", unlock_due[0]));
      void'(unlock_due.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Loop steps: each update's step against the page's formulas, with the
  // tolerances the page gives for the angles and the delay detector
  // ---------------------------------------------------------------------------

  bdg_cmb_status_t status_history[$];
  logic [63:0] time_history[$];
  bdg_cmb_model_t model_history[$];
  int step_errors = 0;
  int steps_checked = 0;

  // floor(value x 2^shift) for a shift of either sign
  function automatic longint scaled(longint value, int shift);
    return shift >= 0 ? value <<< shift : value >>> (-shift);
  endfunction

  function automatic longint sat32(longint value);
    return value > 64'sd2147483647 ? 64'sd2147483647 :
        value < -64'sd2147483648 ? -64'sd2147483648 : value;
  endfunction

  function automatic real gain_of(bdg_gain_t value, int shift);
    return real'(value.mant) * $pow(2.0, real'(shift - int'(value.shift)));
  endfunction

  function automatic void expect_steps(cmb_block_t block, bdg_cmb_cfg_t cfg);
    step_t wanted;
    int ks_then = block.ks;
    int kb_then = block.kb;
    int e = block.freq_scale >> 12;
    int m = block.freq_scale & 4095;
    longint ep = -block.p16;
    longint ef = -block.f16;
    longint d = 0;
    real p_tol = 8.0 + 2.0 * real'(1 << kb_then) + 1.0;
    longint fc = longint'(cmb_ctl.status.freq_corr);
    real d_tol;
    if (block.mp + block.mm > 0.0) begin
      real ratio = 32768.0 * (block.mp - block.mm) / (block.mp + block.mm);
      d = ratio < 0.0 ? -longint'($floor(-ratio)) : longint'($floor(ratio));
      if (d > 32767) d = 32767;
      if (d < -32767) d = -32767;
    end
    d_tol = 32768.0 * (1.0 / 4096.0 + 4.0 * real'(1 << kb_then) / (block.mp + block.mm + 1.0)) + 1.0;
    wanted.at = cycle;
    wanted.theta_step = sat32(scaled(ep * cfg.phase_kp.mant, 16 - int'(cfg.phase_kp.shift)));
    wanted.theta_tol = gain_of(cfg.phase_kp, 16) * p_tol + 2.0;
    wanted.freq_step = sat32(
        scaled(
            ep * cfg.phase_ki.mant * m, 20 - e - ks_then - kb_then - int'(cfg.phase_ki.shift)
        ) + scaled(
            ef * cfg.freq_k.mant * m, 20 - e - ks_then - int'(cfg.freq_k.shift))
    );
    // The step is cut so that freq_corr stops at the ends of its range
    if (wanted.freq_step > 64'sd2147483647 - fc) wanted.freq_step = 64'sd2147483647 - fc;
    if (wanted.freq_step < -64'sd2147483648 - fc) wanted.freq_step = -64'sd2147483648 - fc;
    wanted.freq_tol = gain_of(cfg.phase_ki, 20 - e - ks_then - kb_then) * m * p_tol +
        gain_of(cfg.freq_k, 20 - e - ks_then) * m * 9.0 + 2.0;
    wanted.tau_step =
        sat32(scaled(d * block.decim * cfg.delay_k.mant, 1 - int'(cfg.delay_k.shift)));
    wanted.tau_tol = gain_of(cfg.delay_k, 1) * block.decim * d_tol + 2.0;
    steps_due.push_back(wanted);
  endfunction

  function automatic longint wrap32(longint value);
    logic [31:0] low = 32'(value);
    return longint'($signed(low));
  endfunction

  // A step shows in freq_corr one clock after the update and in tau and theta eight clocks
  // after it, since the status reads them through the six-clock pipeline and the clamp
  function automatic void check_steps();
    status_history.push_back(cmb_ctl.status);
    time_history.push_back(time_now);
    model_history.push_back(ref_in.model);
    if (status_history.size() > 10) begin
      void'(status_history.pop_front());
      void'(time_history.pop_front());
      void'(model_history.pop_front());
    end
    if (steps_due.size() == 0 || steps_due[0].at + 8 != cycle) return;
    begin
      step_t wanted = steps_due.pop_front();
      int now = status_history.size() - 1;
      bdg_cmb_status_t at_update = status_history[now-8];
      bdg_cmb_status_t after = status_history[now-7];
      longint freq_seen = wrap32(longint'(after.freq_corr) - longint'(at_update.freq_corr));
      logic [63:0] t_update = time_history[now-8];
      bdg_cmb_model_t model = model_history[now-8];
      longint tau_model_step = wrap32(
          longint'(bdg_cmb_fixed::tau_model(
              model, t_update + 1
          )) - longint'(bdg_cmb_fixed::tau_model(
              model, t_update))
      );
      longint theta_model_step = wrap32(
          longint'(bdg_cmb_fixed::theta_model(
              model, t_update + 1
          )) - longint'(bdg_cmb_fixed::theta_model(
              model, t_update))
      );
      longint tau_seen = wrap32(
          longint'(status_history[now].tau) - longint'(status_history[now-1].tau)
      ) - tau_model_step;
      longint theta_seen = wrap32(
          longint'(status_history[now].theta) - longint'(status_history[now-1].theta)
      ) - theta_model_step - (longint'(at_update.freq_corr) >>> 16);
      real freq_off = real'(freq_seen - wanted.freq_step);
      real tau_off = real'(tau_seen - wanted.tau_step);
      real theta_off = real'(theta_seen - wanted.theta_step);
      steps_checked++;
      if (freq_off > wanted.freq_tol || -freq_off > wanted.freq_tol || tau_off > wanted.tau_tol ||
          -tau_off > wanted.tau_tol || theta_off > wanted.theta_tol + 1.0 ||
          -theta_off > wanted.theta_tol + 1.0) begin
        step_errors++;
        check(0, $sformatf(
              "steps of the update in clock %0d: tau %0d theta %0d freq %0d, expected %0d +- %0.0f, %0d +- %0.0f, %0d +- %0.0f",
              wanted.at,
              tau_seen,
              theta_seen,
              freq_seen,
              wanted.tau_step,
              wanted.tau_tol,
              wanted.theta_step,
              wanted.theta_tol,
              wanted.freq_step,
              wanted.freq_tol
              ));
      end else checks++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked harness: checks of this clock, the references' step, then the next inputs
  // ---------------------------------------------------------------------------


  always @(posedge clk) begin
    bit a_take;
    bit b_take;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "cmb tb: watchdog after %0d clocks", cycle);
    check(s_axis_iq_tready === rx_rst_n && s_axis_iq_b_tready === rx_rst_n,
          "tready differs from rx_rst_n");
    if (trace && cfg_history.size() > 0 && cfg_history[$].kb_log2 != cmb_ctl.cfg.kb_log2)
      $display("clock %0d: kb_log2 becomes %0d", cycle, cmb_ctl.cfg.kb_log2);
    cfg_history.push_back(cmb_ctl.cfg);
    if (cfg_history.size() > 164) void'(cfg_history.pop_front());
    follow_corrections();
    if (!rx_rst_n) begin
      ref_in.idle(time_now, !rst_n, int'(cmb_ctl.cfg.d_ref));
      if (rst_n && cmb_ctl.model_load) ref_in.model = cmb_ctl.model;
      // Nothing is defined before the first edge in reset
      if (cycle > 0) begin
        check(fe_valid !== 1'b1, "fe_valid in receive reset");
        check(cmb_ctl.evt.align_err !== 1'b1 && cmb_ctl.evt.delay_err !== 1'b1,
              "alignment or delay error in receive reset");
      end
      // The back end's reset is synchronous, so its first clock still shows what was due
      if (cycle > 0 && !rx_rst_n_last) begin
        check(win.valid !== 1'b1 && win.eow !== 1'b1 && rec.valid !== 1'b1, $sformatf(
              "win.valid %b eow %b rec.valid %b in receive reset", win.valid, win.eow, rec.valid));
      end
      if (cycle > 0 && !rx_rst_n_last)
        check(fe_ctl_fe.start !== 1'b1 && fe_ctl_fe.open !== 1'b1 && fe_ctl_fe.close !== 1'b1,
              "front-end event in receive reset");
      reset_back_end();
      event_pipe.delete();
      fe_now = '{default: '0};
      ctl_window = 0;
      blocks.rx_reset();
      blocks_seen = '0;
      steps_due.delete();
      unlock_due.delete();
    end else begin
      if (!rx_rst_n_last)
        check(win.valid !== 1'b1 && win.eow !== 1'b1 && rec.valid !== 1'b1,
              "win or rec valid in the first clock after a receive reset");
      delay_events();
      check_pairs();
      check_link();
      check_record();
      a_take = s_axis_iq_tvalid && s_axis_iq_tready;
      b_take = s_axis_iq_b_tvalid && s_axis_iq_b_tready;
      ref_in.step(time_now, cmb_ctl.cfg.enable, int'(cmb_ctl.cfg.d_ref), fe_now.open, fe_now.close,
                  fe_now.close_cut, cmb_ctl.model_load, cmb_ctl.model, a_take, s_axis_iq_tdata,
                  s_axis_iq_tuser, b_take, s_axis_iq_b_tdata, s_axis_iq_b_tuser);
      check_state();
      follow_blocks();
      check_steps();
      follow_windows();
      if (a_take && !rx_rst_n_last) first_clock_beats++;
    end
    if (traffic && (instant_period > 0 ? cycle % instant_period == 0 : int'(rng.range(
            0, 99
        )) < rate_percent))
      new_instant();
    drive_ports();
    rst_n_last <= rst_n;
    rx_rst_n_last <= rx_rst_n;
    time_now <= time_now + 1;
    cycle++;
  end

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
    ctl_window = 1;
  endtask

  task automatic close_window(bit cut);
    fe_ctl.close <= 1'b1;
    fe_ctl.close_cut <= cut;
    if (load_pending) begin
      cmb_ctl.model <= load_set;
      cmb_ctl.model_load <= 1'b1;
    end
    @(posedge clk);
    fe_ctl.close <= 1'b0;
    fe_ctl.close_cut <= 1'b0;
    cmb_ctl.model_load <= 1'b0;
    load_pending = 0;
    ctl_window   = 0;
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
  // End-of-test checks
  // ---------------------------------------------------------------------------

  function automatic void check_windows();
    check(closed.size() == 0, $sformatf("%0d windows without a record", closed.size()));
    check(open_windows.size() == 0, "a window is still open at the end");
    foreach (windows[w])
    check(windows[w].samples > 0, $sformatf("window %0d has no samples", windows[w].id));
    check(link_errors == 0 && record_errors == 0, $sformatf(
          "%0d output and %0d record mismatches", link_errors, record_errors));
  endfunction

  function automatic void summary(string name);
    check(a_errors == 0 && b_errors == 0 && event_errors == 0, $sformatf(
          "%0d A, %0d B and %0d event mismatches", a_errors, b_errors, event_errors));
    $display(
        "%s: %0d pairs, %0d with B, %0d clamped, %0d windows (A %0d, B %0d, SUM %0d, %0d fallbacks), %0d alignment and %0d delay errors",
        name, pairs, b_pairs, clamped_pairs, windows.size(), source_count[0], source_count[1],
        source_count[2], fallback_count, align_err_count, delay_err_count);
  endfunction

  `include "bdg_cmb_tests.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "cmb_a_path";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("error_limit=%d", error_limit));
    trace = $test$plusargs("trace");
    rng = new(longint'(seed));
    source = new(rng);
    ref_in = new(LINE_SAMPLES);
    blocks = new();
    blocks.trace = trace;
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
    // Long enough for the model pipeline to settle from its unknown start
    full_reset(RX_RESET_CYCLES);

    case (test)
      "cmb_a_path": test_a_path();
      "cmb_align": test_align();
      "cmb_drift": test_drift();
      "cmb_model": test_model();
      "cmb_farrow": test_farrow();
      "cmb_reset": test_reset();
      "cmb_loops": test_loops();
      "cmb_source": test_source();
      "cmb_throughput": test_throughput();
      "cmb_decim": test_decim();
      "cmb_model_load_burst": test_model_load_burst();
      default: $fatal(1, "cmb tb: unknown test %s", test);
    endcase

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
