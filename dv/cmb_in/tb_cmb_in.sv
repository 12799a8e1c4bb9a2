// Testbench of the combiner's input side. A clock-by-clock model written
// from the interface specification predicts every pair, event and status
// value, and the design must match it exactly.
module tb_cmb_in;
  import bdg_pkg::*;

  localparam int LINE_SAMPLES = 1024;
  localparam int DELAY_MAX = LINE_SAMPLES - 128;
  localparam int REACH = LINE_SAMPLES - 32;
  localparam int LATENCY = CMB_LATENCY;
  localparam int MODEL_LAG = 6;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int HISTORY = 64;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic rx_rst_n;
  logic [TIME_W-1:0] time_now;
  logic a_valid;
  logic a_ready;
  logic [31:0] a_data;
  logic a_mark;
  logic b_valid;
  logic b_ready;
  logic [31:0] b_data;
  logic b_mark;
  logic fe_valid;
  logic [31:0] fe_a_data;
  logic [31:0] fe_b_data;
  logic window_open;
  logic window_close;
  logic window_cut;
  logic enable;
  logic [CMB_DREF_W-1:0] d_ref;
  bdg_cmb_model_t model;
  logic model_load;

  bdg_cmb_loop_if loop ();

  bdg_cmb_in #(
      .LINE_SAMPLES(LINE_SAMPLES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_rst_n    (rx_rst_n),
      .time_now    (time_now),
      .a_valid     (a_valid),
      .a_ready     (a_ready),
      .a_data      (a_data),
      .a_mark      (a_mark),
      .b_valid     (b_valid),
      .b_ready     (b_ready),
      .b_data      (b_data),
      .b_mark      (b_mark),
      .fe_valid    (fe_valid),
      .fe_a_data   (fe_a_data),
      .fe_b_data   (fe_b_data),
      .window_open (window_open),
      .window_close(window_close),
      .window_cut  (window_cut),
      .enable      (enable),
      .d_ref       (d_ref),
      .model       (model),
      .model_load  (model_load),
      .loop        (loop)
  );

  string scenario;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("cmb_in tb: cycle %0d: %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "cmb_in tb: watchdog after %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Reference model, one call per clock with that clock's inputs
  // ---------------------------------------------------------------------------

  int sine[257];

  initial begin
    for (int k = 0; k <= 256; k++) begin
      sine[k] = int'($floor(32767.0 * $sin(2.0 * 3.14159265358979323846 * k / 1024.0) + 0.5));
    end
  end

  function automatic longint floor_shift(longint value, int bits);
    return value >>> bits;
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic int farrow(int xm, int x0, int x1, int x2, int mu);
    longint k3, k2, k1, h2, h1, h0;
    k3 = -xm + 3 * x0 - 3 * x1 + x2;
    k2 = 3 * xm - 6 * x0 + 3 * x1;
    k1 = -2 * xm - 3 * x0 + 6 * x1 - x2;
    h2 = k2 + floor_shift(k3 * mu, 16);
    h1 = k1 + floor_shift(h2 * mu, 16);
    h0 = floor_shift(h1 * mu, 16);
    return sat16(x0 + floor_shift(h0 * 10923 + 32768, 16));
  endfunction

  function automatic void nco(logic [31:0] phase, output longint c, output longint s);
    int k, d, e;
    longint s0, c0, a, fs, fc;
    k = phase[29:22];
    d = sine[k];
    e = sine[256-k];
    case (phase[31:30])
      2'd0: begin
        s0 = d;
        c0 = e;
      end
      2'd1: begin
        s0 = e;
        c0 = -d;
      end
      2'd2: begin
        s0 = -d;
        c0 = -e;
      end
      default: begin
        s0 = -e;
        c0 = d;
      end
    endcase
    a  = (longint'(phase[21:9]) * 51472) >>> 16;
    fs = (s0 * 1048576 + 524288 + c0 * a) >>> 20;
    fc = (c0 * 1048576 + 524287 - s0 * a) >>> 20;
    s  = fs > 32767 ? 32767 : fs < -32767 ? -32767 : fs;
    c  = fc > 32767 ? 32767 : fc < -32767 ? -32767 : fc;
  endfunction

  function automatic logic [31:0] rotate(int yi, int yq, logic [31:0] phase);
    longint c, s;
    int bi, bq;
    nco(phase, c, s);
    bi = sat16((yi * c + yq * s + 16384) >>> 15);
    bq = sat16((yq * c - yi * s + 16384) >>> 15);
    return {bq[15:0], bi[15:0]};
  endfunction

  // Model state in the current clock
  bdg_cmb_model_t m_set;
  logic [31:0] m_tau_corr;
  logic [31:0] m_freq_corr;
  logic [47:0] m_phase_corr;
  logic [31:0] m_tau_hist[HISTORY];
  logic [31:0] m_theta_hist[HISTORY];
  int m_delay;
  int m_limit;
  bit m_window;
  longint m_wa;
  longint m_nb;
  bit m_aligned;
  longint m_off;
  bit m_pa;
  bit m_pb;
  longint m_pa_index;
  longint m_pb_index;
  longint m_pa_clock;
  longint m_pb_clock;
  logic [31:0] m_a_samples[longint];
  logic [31:0] m_b_samples[longint];
  longint m_last_point;
  int m_last_delay;
  bit m_unaligned_since;
  int m_a_refill;
  int m_b_refill;
  bit m_align_err_next;
  bit m_delay_err_next;
  logic [31:0] m_tau_status_next;
  logic [31:0] m_theta_status_next;
  bit m_active;

  // Counts of what the run reached
  int seen_b_pairs = 0;
  int seen_a_pairs = 0;
  int seen_align_errors = 0;
  int seen_delay_errors = 0;
  int seen_alignments = 0;
  int seen_b_jumps = 0;
  int seen_a_jumps = 0;

  // Expected pairs by output clock
  logic [63:0] expect_pair[longint];

  function automatic void model_reset_receive();
    m_tau_corr = '0;
    m_freq_corr = '0;
    m_phase_corr = '0;
    m_window = 0;
    m_wa = 0;
    m_nb = 0;
    m_aligned = 0;
    m_off = 0;
    m_pa = 0;
    m_pb = 0;
    m_a_samples.delete();
    m_b_samples.delete();
    m_unaligned_since = 1;
    m_a_refill = 0;
    m_b_refill = 0;
    m_align_err_next = 0;
    m_delay_err_next = 0;
    expect_pair.delete();
  endfunction

  function automatic logic [31:0] tau_model(longint t);
    logic signed [39:0] dt;
    logic signed [71:0] product;
    dt = 40'(t - longint'(m_set.t0));
    product = 72'(m_set.tau_rate) * 72'(dt);
    return m_set.tau0 + 32'(product >>> 32);
  endfunction

  function automatic logic [31:0] theta_model(longint t);
    logic signed [39:0] dt;
    logic signed [71:0] product;
    dt = 40'(t - longint'(m_set.t0));
    product = 72'(m_set.fringe) * 72'(dt);
    return m_set.theta0 + 32'(product >>> 16);
  endfunction

  function automatic int limited_delay(int value);
    return value > DELAY_MAX ? DELAY_MAX : value;
  endfunction

  function automatic bit b_in_line(longint index, longint wb);
    return index - m_off >= 0 && index < wb && index >= wb - REACH;
  endfunction

  // One clock: inputs as seen in clock c, state moves to clock c + 1
  function automatic void model_clock(longint c);
    logic [31:0] tau_now;
    logic [31:0] theta_now;
    logic [31:0] tau_used;
    logic [31:0] theta_used;
    longint low;
    longint high;
    longint tau_c;
    longint wb;
    bit a_beat;
    bit b_beat;
    bit a_new;
    bit b_new;
    bit pair;
    longint pair_a;
    longint pair_b;
    bit error;
    bit a_left;
    bit b_left;
    bit pa_next;
    bit pb_next;
    longint pa_index_next;
    longint pb_index_next;
    longint pa_clock_next;
    longint pb_clock_next;
    bit consumed_pa;
    bit consumed_pb;
    int delay_next;

    // Models of this clock
    tau_now = tau_model(longint'(time_now)) + m_tau_corr;
    theta_now = theta_model(longint'(time_now)) + m_phase_corr[47:16];
    m_tau_hist[c%HISTORY] = tau_now;
    m_theta_hist[c%HISTORY] = theta_now;
    tau_used = m_tau_hist[(c-MODEL_LAG)%HISTORY];
    theta_used = m_theta_hist[(c-MODEL_LAG)%HISTORY];

    // Status and events of this clock
    if (m_active && rx_rst_n) begin
      check(loop.tau == m_tau_status_next, $sformatf(
            "tau status %h, expected %h", loop.tau, m_tau_status_next));
      check(loop.theta == m_theta_status_next, $sformatf(
            "theta status %h, expected %h", loop.theta, m_theta_status_next));
      check(loop.freq_corr == m_freq_corr, "freq_corr");
      check(loop.aligned == m_aligned, $sformatf(
            "aligned %0d, expected %0d", loop.aligned, m_aligned));
      check(loop.align_err == m_align_err_next, "align_err");
      check(loop.delay_err == m_delay_err_next, "delay_err");
      check(a_ready && b_ready, "readies low out of reset");
      check(fe_valid == expect_pair.exists(c), $sformatf("fe_valid %0d", fe_valid));
      if (fe_valid && expect_pair.exists(c)) begin
        check(fe_a_data == expect_pair[c][31:0], $sformatf(
              "A %h, expected %h", fe_a_data, expect_pair[c][31:0]));
        check(fe_b_data == expect_pair[c][63:32], $sformatf(
              "B %h, expected %h", fe_b_data, expect_pair[c][63:32]));
      end
    end else if (m_active) begin
      check(!a_ready && !b_ready && !fe_valid, "ready or valid in the receive reset");
    end
    if (expect_pair.exists(c)) expect_pair.delete(c);

    // Clamp with D of this clock
    low   = (longint'(m_delay) - DELAY_MAX) * 65536;
    high  = (longint'(m_delay) - 2) * 65536 + 65535;
    tau_c = longint'($signed(tau_used));
    if (tau_c < low) tau_c = low;
    if (tau_c > high) tau_c = high;
    m_tau_status_next = 32'(tau_c);
    m_theta_status_next = theta_used;

    a_beat = a_valid && rx_rst_n;
    b_beat = b_valid && rx_rst_n;
    m_align_err_next = 0;
    m_delay_err_next = 0;

    if (rx_rst_n) begin
      if (b_beat) m_b_samples[m_nb] = b_data;
      if (a_beat) m_a_samples[m_wa] = a_data;
      wb = m_nb + (b_beat ? 1 : 0) + m_off;

      // Pair of this beat
      if (a_beat) begin
        longint j;
        longint p;
        int mu;
        logic [31:0] a_out;
        logic [31:0] b_out;
        bit a_jump;
        bit b_jump;
        j = m_wa;
        p = (longint'(j - m_delay) * 65536 + tau_c) >>> 16;
        mu = int'((longint'(j - m_delay) * 65536 + tau_c) & 65535);
        m_delay_err_next = enable && tau_c != longint'($signed(tau_used));
        a_jump = j > 0 && (m_delay - m_last_delay > 1 || m_last_delay - m_delay > 1);
        if (a_jump) m_a_refill = 8;
        a_out  = (j >= m_delay && m_a_refill == 0) ? m_a_samples[j-m_delay] : '0;
        b_jump = m_aligned && (m_unaligned_since || p - m_last_point < 0 || p - m_last_point > 2);
        if (b_jump) m_b_refill = 8;
        b_out = '0;
        if (m_aligned && m_b_refill == 0 && b_in_line(p - 1, wb) && b_in_line(p + 2, wb)) begin
          logic [31:0] xm, x0, x1, x2;
          int yi, yq;
          xm = m_b_samples[p-1-m_off];
          x0 = m_b_samples[p-m_off];
          x1 = m_b_samples[p+1-m_off];
          x2 = m_b_samples[p+2-m_off];
          yi = farrow(
              int'($signed(
                  xm[15:0]
              )),
              int'($signed(
                  x0[15:0]
              )),
              int'($signed(
                  x1[15:0]
              )),
              int'($signed(
                  x2[15:0]
              )),
              mu
          );
          yq = farrow(
              int'($signed(
                  xm[31:16]
              )),
              int'($signed(
                  x0[31:16]
              )),
              int'($signed(
                  x1[31:16]
              )),
              int'($signed(
                  x2[31:16]
              )),
              mu
          );
          b_out = rotate(yi, yq, theta_used);
        end
        expect_pair[c+LATENCY] = {b_out, a_out};
        if (b_out != '0) seen_b_pairs++;
        if (a_out != '0) seen_a_pairs++;
        if (m_delay_err_next) seen_delay_errors++;
        if (a_jump) seen_a_jumps++;
        if (b_jump) seen_b_jumps++;
        if (m_a_refill > 0) m_a_refill--;
        if (m_b_refill > 0) m_b_refill--;
        m_last_point = p;
        m_last_delay = m_delay;
        m_unaligned_since = !m_aligned;
      end else if (!m_aligned) begin
        m_unaligned_since = 1;
      end

      // Marks and alignment
      a_new = a_beat && a_mark;
      b_new = b_beat && b_mark;
      pair = 0;
      consumed_pa = 0;
      consumed_pb = 0;
      pa_next = m_pa;
      pb_next = m_pb;
      pa_index_next = m_pa_index;
      pb_index_next = m_pb_index;
      pa_clock_next = m_pa_clock;
      pb_clock_next = m_pb_clock;
      a_left = a_new;
      b_left = b_new;
      if (b_new && m_pa) begin
        pair = 1;
        pair_a = m_pa_index;
        pair_b = m_nb;
        consumed_pa = 1;
        b_left = 0;
      end else if (a_new && m_pb) begin
        pair = 1;
        pair_a = m_wa;
        pair_b = m_pb_index;
        consumed_pb = 1;
        a_left = 0;
      end else if (a_new && b_new) begin
        pair   = 1;
        pair_a = m_wa;
        pair_b = m_nb;
        a_left = 0;
        b_left = 0;
      end
      error = 0;
      if (m_aligned && enable) begin
        if (pair && pair_a != pair_b + m_off) error = 1;
        if (m_pa && !consumed_pa && c == m_pa_clock + 64) error = 1;
        if (m_pb && !consumed_pb && c == m_pb_clock + 64) error = 1;
        if (a_left && m_pa && !consumed_pa) error = 1;
        if (b_left && m_pb && !consumed_pb) error = 1;
        if (wb - (m_wa + (a_beat ? 1 : 0)) > 64 || wb - (m_wa + (a_beat ? 1 : 0)) < -64) error = 1;
      end
      if (consumed_pa) pa_next = 0;
      if (consumed_pb) pb_next = 0;
      if (m_pa && !consumed_pa && c == m_pa_clock + 64) pa_next = 0;
      if (m_pb && !consumed_pb && c == m_pb_clock + 64) pb_next = 0;
      if (a_left && !(m_pa && !consumed_pa)) begin
        pa_next = 1;
        pa_index_next = m_wa;
        pa_clock_next = c;
      end
      if (b_left && !(m_pb && !consumed_pb)) begin
        pb_next = 1;
        pb_index_next = m_nb;
        pb_clock_next = c;
      end
      if (!enable || error) begin
        m_aligned = 0;
        m_pa = 0;
        m_pb = 0;
        m_align_err_next = error;
        if (error) seen_align_errors++;
      end else begin
        if (pair && !m_aligned) begin
          seen_alignments++;
          m_aligned = 1;
          m_off = pair_a - pair_b;
        end
        m_pa = pa_next;
        m_pb = pb_next;
        m_pa_index = pa_index_next;
        m_pb_index = pb_index_next;
        m_pa_clock = pa_clock_next;
        m_pb_clock = pb_clock_next;
      end

      if (a_beat) m_wa++;
      if (b_beat) m_nb++;
    end

    // Reference delay and window
    delay_next = (!m_window || window_close || window_cut || !rx_rst_n) ? m_limit : m_delay;
    m_limit = limited_delay(int'(d_ref));
    if (!rx_rst_n) m_window = 0;
    else if (window_open) m_window = 1;
    else if (window_close || window_cut) m_window = 0;
    m_delay = delay_next;

    // Corrections and model set
    if (!rx_rst_n || model_load) begin
      m_tau_corr   = '0;
      m_freq_corr  = '0;
      m_phase_corr = '0;
    end else begin
      m_phase_corr = m_phase_corr + 48'($signed(m_freq_corr)) +
          (loop.update ? {loop.theta_step, 16'h0000} : 48'h0);
      if (loop.update) begin
        m_tau_corr  = m_tau_corr + loop.tau_step;
        m_freq_corr = m_freq_corr + loop.freq_step;
      end
    end
    if (model_load) m_set = model;
    if (!rx_rst_n) begin
      model_reset_receive();
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_set   = '0;
      m_delay = 0;
      model_reset_receive();
      for (int k = 0; k < HISTORY; k++) begin
        m_tau_hist[k]   = '0;
        m_theta_hist[k] = '0;
      end
      m_active = 0;
    end else begin
      model_clock(cycle);
      m_active = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Sample values by stream index
  logic [31:0] stream[longint];

  function automatic logic [31:0] sample_value(longint index);
    if (!stream.exists(index)) stream[index] = $urandom();
    return stream[index];
  endfunction

  logic [63:0] time_base = 64'h0000_0123_4567_0000;

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "straight";
    rst_n = 1'b0;
    rx_rst_n = 1'b0;
    a_valid = 1'b0;
    b_valid = 1'b0;
    a_mark = 1'b0;
    b_mark = 1'b0;
    a_data = '0;
    b_data = '0;
    window_open = 1'b0;
    window_close = 1'b0;
    window_cut = 1'b0;
    enable = 1'b0;
    d_ref = '0;
    model = '0;
    model_load = 1'b0;
    loop.update = 1'b0;
    loop.tau_step = '0;
    loop.theta_step = '0;
    loop.freq_step = '0;
    time_now = time_base;
    repeat (10) @(posedge clk);
    #1;
    rst_n = 1'b1;
    rx_rst_n = 1'b1;
    run(scenario);
    repeat (LATENCY + 4) begin
      @(posedge clk);
      #1;
      a_valid = 1'b0;
      b_valid = 1'b0;
    end
    $display("cmb_in tb: %0d A and %0d B pairs nonzero, %0d alignments, %0d alignment errors,",
             seen_a_pairs, seen_b_pairs, seen_alignments, seen_align_errors);
    $display("cmb_in tb: %0d delay errors, %0d A jumps, %0d B jumps", seen_delay_errors,
             seen_a_jumps, seen_b_jumps);
    reached(scenario);
    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  always @(posedge clk) begin
    time_now <= time_now + 1'b1;
  end

  // Both ports follow one plan of sample clocks, made 80 clocks ahead: A
  // takes sample k at plan[k], B at plan[k] + skew. A B sample whose clock
  // has already passed (after a change of skew) is lost.
  longint plan[longint];
  longint plan_count = 0;
  longint plan_end = 0;
  longint a_next = 0;
  longint b_next = 0;
  int a_chance = 60;
  int skew = 5;
  int mark_every = 250;
  bit a_marks = 1;
  bit b_marks = 1;
  int b_mark_offset = 0;
  int skip_b_beats = 0;

  task automatic step(int clocks);
    repeat (clocks) begin
      longint now;
      @(posedge clk);
      #1;
      now = cycle;
      a_valid = 1'b0;
      a_mark = 1'b0;
      b_valid = 1'b0;
      b_mark = 1'b0;
      model_load = 1'b0;
      loop.update = 1'b0;
      window_open = 1'b0;
      window_close = 1'b0;
      window_cut = 1'b0;
      if (plan_end < now) plan_end = now;
      while (plan_end < now + 80) begin
        plan_end++;
        if ($urandom_range(99) < a_chance) begin
          plan[plan_count] = plan_end;
          plan_count++;
        end
      end
      if (rx_rst_n && plan.exists(a_next) && plan[a_next] == now) begin
        a_valid = 1'b1;
        a_data  = sample_value(a_next);
        a_mark  = a_marks && (a_next % mark_every == 0);
        a_next++;
      end
      while (plan.exists(b_next) && plan[b_next] + skew < now) b_next++;
      if (rx_rst_n && plan.exists(b_next) && plan[b_next] + skew == now) begin
        if (skip_b_beats > 0) begin
          skip_b_beats--;
        end else begin
          b_valid = 1'b1;
          b_data  = sample_value(b_next + 1000000);
          b_mark  = b_marks && ((b_next + b_mark_offset) % mark_every == 0);
        end
        b_next++;
      end
    end
  endtask

  task automatic receive_reset(int clocks);
    @(posedge clk);
    #1;
    rx_rst_n = 1'b0;
    a_valid  = 1'b0;
    b_valid  = 1'b0;
    repeat (clocks) @(posedge clk);
    #1;
    rx_rst_n = 1'b1;
    a_next   = 0;
    b_next   = 0;
    plan.delete();
    plan_count = 0;
    plan_end   = cycle + 2;
    stream.delete();
  endtask

  // Model load in the present clock
  function automatic void load_model(logic [31:0] tau0, logic [31:0] tau_rate, logic [31:0] theta0,
                                     logic [31:0] fringe, logic [63:0] t0);
    model.tau0 = tau0;
    model.tau_rate = tau_rate;
    model.theta0 = theta0;
    model.fringe = fringe;
    model.t0 = t0;
    model_load = 1'b1;
  endfunction

  task automatic random_windows(int clocks);
    repeat (clocks / 50) begin
      step($urandom_range(10, 90));
      case ($urandom_range(
          5
      ))
        0: window_open = 1'b1;
        1: window_close = 1'b1;
        2: window_cut = 1'b1;
        3: d_ref = CMB_DREF_W'($urandom_range(0, 300));
        4: begin
          window_close = 1'b1;
          window_open  = 1'b1;
        end
        default: d_ref = CMB_DREF_W'($urandom_range(60, 200));
      endcase
    end
  endtask

  // Each scenario must reach what it is there for
  function automatic void reached(string name);
    check(seen_a_pairs > 1000, "too few A pairs");
    case (name)
      "straight": check(seen_b_pairs == 0 && seen_alignments == 0, "B without the combiner");
      "delay": check(seen_b_pairs > 5000 && seen_align_errors == 0, "too few B pairs");
      "align":
      check(seen_align_errors >= 4 && seen_alignments >= 5 && seen_b_pairs > 3000,
            "alignment errors or realignments missing");
      "loops": check(seen_b_pairs > 3000 && seen_b_jumps >= 2, "loop steps not seen");
      "windows": check(seen_a_jumps >= 5 && seen_b_pairs > 3000, "D changes not seen");
      "resets":
      check(seen_delay_errors > 100 && seen_alignments >= 2 && seen_b_pairs > 1000,
            "resets or clamps not seen");
      default: ;
    endcase
  endfunction

  task automatic run(string name);
    case (name)
      "straight": begin
        a_chance = 100;
        step(500);
        a_chance = 40;
        step(2000);
        d_ref = 5;
        step(1000);
      end
      "delay": begin
        enable = 1'b1;
        d_ref = 120;
        skew = 7;
        a_chance = 70;
        step(200);
        load_model(32'sh0014_4000, 32'sd40000, 32'h1234_5678, 32'sd900000000, time_now + 64'd100);
        step(6000);
        load_model(-32'sh0010_8000, -32'sd300000, 32'h8000_0000, -32'sd1500000000, time_now);
        step(6000);
        receive_reset(16);
        skew = -9;
        step(4000);
        a_chance = 100;
        step(3000);
      end
      "align": begin
        enable = 1'b1;
        d_ref = 100;
        a_chance = 80;
        skew = 20;
        load_model(32'sh0003_2000, 32'sd0, 32'h0, 32'sd0, 64'h0);
        step(3000);
        b_mark_offset = 1;
        step(1500);
        b_mark_offset = 0;
        step(1500);
        b_marks = 0;
        step(1500);
        b_marks = 1;
        step(1000);
        skip_b_beats = 3;
        step(2000);
        skew = -40;
        step(2000);
        enable = 1'b0;
        step(300);
        enable = 1'b1;
        step(2000);
        a_marks = 0;
        step(800);
        a_marks = 1;
        step(1500);
      end
      "loops": begin
        enable = 1'b1;
        d_ref = 90;
        a_chance = 65;
        load_model(32'sh0005_0000, 32'sd2000000, 32'h4000_0000, 32'sd200000000, time_now);
        repeat (40) begin
          step($urandom_range(50, 300));
          loop.update = 1'b1;
          loop.tau_step = 32'($signed($urandom_range(0, 40000)) - 20000);
          loop.theta_step = $urandom();
          loop.freq_step = 32'($signed($urandom_range(0, 2000000)) - 1000000);
        end
        step(300);
        loop.update   = 1'b1;
        loop.tau_step = 32'sh0005_0000;
        step(300);
        loop.update   = 1'b1;
        loop.tau_step = -32'sh0003_0000;
        step(500);
        load_model(32'sh0007_0000, -32'sd2000000, 32'h0, 32'sd0, time_now);
        step(1000);
      end
      "windows": begin
        enable   = 1'b1;
        a_chance = 75;
        load_model(32'sh0002_8000, 32'sd100000, 32'h0, 32'sd100000000, time_now);
        random_windows(20000);
        step(500);
      end
      "resets": begin
        enable = 1'b1;
        d_ref = 80;
        a_chance = 70;
        load_model(32'sh0004_0000, 32'sd30000, 32'h1000_0000, 32'sd300000000, time_now);
        step(2500);
        receive_reset(16);
        step(2500);
        loop.update   = 1'b1;
        loop.tau_step = 32'sh0000_8000;
        step(300);
        receive_reset(3);
        d_ref = 0;
        step(1000);
        load_model(32'sh7000_0000, 32'sd0, 32'h0, 32'sd0, time_now);
        step(1000);
        load_model(32'sh0001_0000, 32'sd0, 32'h0, 32'sd0, time_now);
        d_ref = 1000;
        step(2000);
      end
      default: $fatal(1, "cmb_in tb: unknown scenario %s", name);
    endcase
  endtask

endmodule
