// Timing unit testbench in the PM carrier mode
module tb_tim_pm;
  import bdg_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam real PI = 3.14159265358979;
  localparam real AMPLITUDE = 1000.0;
  localparam real CARRIER_ARM = 600.0;
  localparam real RAIL_SCALE = 6.0;
  localparam real ROLLOFF = 0.35;
  localparam longint ONE = 64'sd1 << 32;
  localparam longint INT_LIMIT = 64'sd1 << 26;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  task automatic drive_tick();
    @(posedge clk);
    #1;
  endtask

  bdg_link_if #(.DATA_W($bits(bdg_sample_t))) in_link ();
  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) out_link ();
  bdg_cfg_if cfg ();

  bdg_tim dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_link (in_link),
      .out_link(out_link),
      .cfg     (cfg)
  );

  int checks = 0;
  int errors = 0;
  int cycle = 0;
  bdg_cfg_t cfg_value;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom() + 1.0) / 4294967297.0;
    u2 = $urandom() / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Raised-cosine pulse at the chip rate, time in chips. It passes the
  // subcarrier's fundamental at half the chip rate and stops its harmonics.
  function automatic real raised_cosine(real t);
    real x = 2.0 * ROLLOFF * t;
    real sinc = (t == 0.0) ? 1.0 : $sin(PI * t) / (PI * t);
    if (x > 0.999 && x < 1.001 || x < -0.999 && x > -1.001) return (PI / 4.0) * sinc;
    return sinc * $cos(PI * ROLLOFF * t) / (1.0 - x * x);
  endfunction

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // PM burst generator
  // ---------------------------------------------------------------------------

  int sc_cycles = 1;
  int preamble_len = 256;
  int symbols = 400;
  real rate_error_ppm = 0.0;
  real seed_error = 0.0;
  real esn0_db = 25.0;
  real arm_phase = 0.0;
  int index_frac = 0;
  int burst_id = 0;

  real chip[$];
  int in_i[$];
  int in_q[$];
  real period_true;

  // Preamble bit k, mapped to +1 or -1
  function automatic real preamble_symbol(int k);
    logic [23:0] lfsr = cfg_value.pre_seed;
    for (int j = 0; j < k; j++) lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
    return lfsr[0] ? -1.0 : 1.0;
  endfunction

  function automatic void generate_burst();
    logic [23:0] lfsr = cfg_value.pre_seed;
    int chips_per_symbol = 2 * sc_cycles;
    real d, t0, t, arm, sigma;
    real axis_i = $cos(arm_phase);
    real axis_q = $sin(arm_phase);
    int  samples;
    chip.delete();
    in_i.delete();
    in_q.delete();
    for (int k = 0; k < symbols; k++) begin
      if (k < preamble_len) begin
        d = lfsr[0] ? -1.0 : 1.0;
        lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
      end else begin
        d = ($urandom() & 1) ? -1.0 : 1.0;
      end
      for (int c = 0; c < chips_per_symbol; c++) chip.push_back((c % 2 == 0) ? d : -d);
    end

    // Data arm along the axis, the residual carrier 90 degrees ahead of it
    period_true = 2.0 / (1.0 + rate_error_ppm * 1.0e-6);
    t0 = 8.0 + index_frac / 256.0 + seed_error;
    sigma = AMPLITUDE / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
    samples = $rtoi(t0 + chip.size() * period_true) + 4;
    for (int n = 0; n < samples; n++) begin
      int center = $rtoi((n - t0) / period_true);
      arm = 0.0;
      for (int k = center - 10; k <= center + 10; k++) begin
        if (k >= 0 && k < chip.size()) begin
          t = (n - t0) / period_true - k;
          arm += chip[k] * raised_cosine(t);
        end
      end
      in_i.push_back($rtoi(AMPLITUDE * arm * axis_i - CARRIER_ARM * axis_q + sigma * gauss()));
      in_q.push_back($rtoi(AMPLITUDE * arm * axis_q + CARRIER_ARM * axis_i + sigma * gauss()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver, sink and monitor
  // ---------------------------------------------------------------------------

  int valid_pct = 100;
  int ready_pct = 100;
  bdg_desc_t start_desc;

  always begin
    drive_tick();
    out_link.ready = ($urandom_range(0, 99) < ready_pct);
    out_link.desc_ready = ($urandom_range(0, 99) < ready_pct);
  end

  task automatic send_desc(bdg_desc_t d);
    in_link.desc = d;
    in_link.desc_valid = 1'b1;
    #1;
    while (!in_link.desc_ready) begin
      drive_tick();
      #1;
    end
    drive_tick();
    in_link.desc_valid = 1'b0;
  endtask

  task automatic drive_burst();
    bdg_sample_t s;
    start_desc.kind = DESC_START;
    start_desc.burst_id = 8'(burst_id);
    start_desc.acq.index_frac = 8'(index_frac);
    send_desc(start_desc);
    for (int n = 0; n < in_i.size(); n++) begin
      while ($urandom_range(0, 99) >= valid_pct) drive_tick();
      s.i = 12'(in_i[n]);
      s.q = 12'(in_q[n]);
      in_link.data = s;
      in_link.burst_id = 8'(burst_id);
      in_link.valid = 1'b1;
      #1;
      while (!in_link.ready) begin
        drive_tick();
        #1;
      end
      drive_tick();
      in_link.valid = 1'b0;
    end
    start_desc.kind = DESC_END;
    send_desc(start_desc);
  endtask

  real out_i[$];
  real out_q[$];
  bit used[$];
  bdg_desc_t end_desc;
  int ends = 0;
  int starts = 0;

  // The detector's gate is read where the unit registers it for each output
  always begin
    @(posedge clk);
    #2;
    if (rst_n) begin
      if (dut.g1_valid) used.push_back(dut.g1_gate);
      if (out_link.valid && out_link.ready) begin
        bdg_symbol_t s;
        s = out_link.data;
        out_i.push_back(real'($signed(s.i)));
        out_q.push_back(real'($signed(s.q)));
      end
      if (out_link.desc_valid && out_link.desc_ready) begin
        if (out_link.desc.kind == DESC_START) starts++;
        else begin
          ends++;
          end_desc = out_link.desc;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop model from the specification, chips in place of symbols
  // ---------------------------------------------------------------------------

  real model_i[$];
  real model_q[$];
  bit model_used[$];
  real model_instant[$];
  longint model_rate;

  function automatic real input_rail(int n, bit q_rail);
    if (n < 0 || n >= in_i.size()) return 0.0;
    return q_rail ? real'(in_q[n]) : real'(in_i[n]);
  endfunction

  // Six times the cubic Lagrange value at base + mu
  function automatic real interpolate(int base, int mu16, bit q_rail);
    real xm = input_rail(base - 1, q_rail);
    real x0 = input_rail(base, q_rail);
    real x1 = input_rail(base + 1, q_rail);
    real x2 = input_rail(base + 2, q_rail);
    real mu = mu16 / 65536.0;
    real c3 = -xm + 3.0 * x0 - 3.0 * x1 + x2;
    real c2 = 3.0 * xm - 6.0 * x0 + 3.0 * x1;
    real c1 = -2.0 * xm - 3.0 * x0 + 6.0 * x1 - x2;
    return 6.0 * x0 + ((c3 * mu + c2) * mu + c1) * mu;
  endfunction

  function automatic longint rail_round(real value);
    longint r = longint'($floor(value + 0.5));
    if (r > 32767) return 32767;
    if (r < -32768) return -32768;
    return r;
  endfunction

  function automatic longint gain_term(longint e, bdg_gain_t g);
    return (e * longint'(g.mant)) >>> g.shift;
  endfunction

  // Known chip value a(floor(k / 2N)) (-1)^k of preamble chip k
  function automatic real pattern_chip(int k);
    real a = preamble_symbol(k / (2 * sc_cycles));
    return (k % 2 == 0) ? a : -a;
  endfunction

  function automatic void run_model();
    longint r = (64'sd10 << 32) + (longint'(index_frac) << 24);
    longint integ = 0;
    longint u, period, s;
    longint y_i[$], y_q[$], m_i[$], m_q[$], e_list[$];
    int known = 2 * sc_cycles * preamble_len;
    int k = 0;
    real chip_now = 0.0, chip_prev = 0.0;
    model_i.delete();
    model_q.delete();
    model_used.delete();
    model_instant.delete();
    m_i.push_back(0);
    m_q.push_back(0);
    for (int n = 0; n < in_i.size(); n++) begin
      if (r < ONE) begin
        int mu16 = int'((r >> 16) & 64'hffff);
        real v_i = interpolate(n - 2, mu16, 1'b0);
        real v_q = interpolate(n - 2, mu16, 1'b1);
        longint e = 0;
        longint e_late;
        bit use_error;
        model_i.push_back(v_i);
        model_q.push_back(v_q);
        model_instant.push_back(real'(n - 2) + real'(r) / real'(ONE));
        y_i.push_back(rail_round(v_i));
        y_q.push_back(rail_round(v_q));

        // Gardner error, used over the preamble only where the chip pattern changes sign
        if (k < known) chip_now = pattern_chip(k);
        use_error = (k >= 1) && (k >= known || chip_now != chip_prev);
        chip_prev = chip_now;
        if (use_error) begin
          e = (m_i[k] * (y_i[k] - y_i[k-1]) + m_q[k] * (y_q[k] - y_q[k-1])) >>> 12;
          if (e > 131071) e = 131071;
          if (e < -131071) e = -131071;
        end
        model_used.push_back(use_error);
        e_list.push_back(e);

        // Period of chip k from the error of chip k-8
        e_late = (k >= 8) ? e_list[k-8] : 0;
        u = integ - gain_term(e_late, start_desc.prof.tim.ki);
        integ = (u > INT_LIMIT) ? INT_LIMIT : (u < -INT_LIMIT) ? -INT_LIMIT : u;
        period = (64'sd2 << 32) + u - gain_term(e_late, start_desc.prof.tim.kp);

        // Midpoint to the next chip
        s = r + (period >>> 1);
        m_i.push_back(rail_round(
                      interpolate(n - 2 + int'(s >>> 32), int'((s >> 16) & 64'hffff), 1'b0)));
        m_q.push_back(rail_round(
                      interpolate(n - 2 + int'(s >>> 32), int'((s >> 16) & 64'hffff), 1'b1)));
        r = r - ONE + period;
        k++;
      end else begin
        r = r - ONE;
      end
    end
    model_rate = integ;
  endfunction

  function automatic bdg_gain_t gain_of(real value);
    bdg_gain_t g;
    int shift = 0;
    if (value > 65535.0) $fatal(1, "gain %f does not fit the gain format", value);
    while (value * (2.0 ** (shift + 1)) < 65535.0 && shift < 62) shift++;
    g.mant  = 16'($rtoi(value * (2.0 ** shift)));
    g.shift = 6'(shift);
    return g;
  endfunction

  // ---------------------------------------------------------------------------
  // One burst against the model and the transmitted chips
  // ---------------------------------------------------------------------------

  task automatic run_burst(string label, int settle);
    int  off_model = 0;
    int  gate_errors = 0;
    int  bad = 0;
    int  counted = 0;
    int  known;
    real sum_sq = 0.0;
    real time_sq = 0.0;
    real time_worst = 0.0;
    real time_sum = 0.0;
    real rms, time_rms, expected_rate, rate_gap;
    real axis_i = $cos(arm_phase);
    real axis_q = $sin(arm_phase);
    out_i.delete();
    out_q.delete();
    used.delete();
    starts = 0;
    ends   = 0;
    generate_burst();
    run_model();
    drive_burst();
    while (ends == 0) drive_tick();
    check(starts == 1, {label, ": one START"});
    check(end_desc.res.slips == 8'd5, {label, ": END fields of other units kept"});

    // Every chip of the input is emitted, each within 1 LSB of the model
    check(out_i.size() == model_i.size(), $sformatf(
          "%s: %0d chips out, model %0d", label, out_i.size(), model_i.size()));
    for (int k = 0; k < out_i.size() && k < model_i.size(); k++) begin
      checks++;
      if (absolute(out_i[k] - model_i[k]) > 1.0 || absolute(out_q[k] - model_q[k]) > 1.0) begin
        if (off_model < 5)
          fail($sformatf(
               "%s: chip %0d is (%0.0f, %0.0f), model (%0.2f, %0.2f)",
               label,
               k,
               out_i[k],
               out_q[k],
               model_i[k],
               model_q[k]
               ));
        off_model++;
      end
    end
    if (off_model > 5) fail($sformatf("%s: %0d chips off the model in all", label, off_model));

    // Detector use of every chip, exactly as the chip pattern gives it
    known = 2 * sc_cycles * preamble_len;
    check(used.size() == model_used.size(), $sformatf(
          "%s: %0d detector outputs, model %0d", label, used.size(), model_used.size()));
    for (int k = 0; k < used.size() && k < model_used.size(); k++) begin
      checks++;
      if (used[k] != model_used[k]) begin
        if (gate_errors < 5)
          fail($sformatf(
               "%s: chip %0d (symbol %0d, chip %0d of it) detector use %0b, expected %0b",
               label,
               k,
               k / (2 * sc_cycles),
               k % (2 * sc_cycles),
               used[k],
               model_used[k]
               ));
        gate_errors++;
      end
    end

    // Data arm against the transmitted chips once the loop has settled. The
    // cubic interpolator loses up to 12% of the fundamental's amplitude at
    // mu = 0.5, so the lock is judged on the instants rather than on the RMS
    // error vector, which is reported.
    for (int k = settle; k < out_i.size() && k < chip.size() - 4; k++) begin
      real late = model_instant[k] - (8.0 + index_frac / 256.0 + seed_error + k * period_true);
      real arm = (out_i[k] * axis_i + out_q[k] * axis_q) / (RAIL_SCALE * AMPLITUDE);
      real carrier = (out_q[k] * axis_i - out_i[k] * axis_q) / (RAIL_SCALE * AMPLITUDE);
      real d_arm = arm - chip[k];
      real d_carrier = carrier - CARRIER_ARM / AMPLITUDE;
      real err = $sqrt(d_arm * d_arm + d_carrier * d_carrier);
      sum_sq += err * err;
      time_sq += late * late;
      time_sum += late;
      if (absolute(late) > time_worst) time_worst = absolute(late);
      counted++;
      checks++;
      if (err > 0.4) bad++;
    end
    rms = $sqrt(sum_sq / (counted > 0 ? counted : 1));
    check(counted > 0 && bad == 0, $sformatf(
          "%s: %0d chips with error vector beyond 0.4 (a slipped chip gives about 2)", label, bad));
    time_rms = $sqrt(time_sq / (counted > 0 ? counted : 1));
    check(
        time_rms < 0.05 && time_worst < 0.25, $sformatf(
        "%s: instants off the chips by %.4f samples RMS, %.4f at worst", label, time_rms, time_worst
        ));

    // Chip period against the generator and against the model
    expected_rate = (period_true - 2.0) * (2.0 ** 32);
    check(absolute(real'(end_desc.res.tim_rate) - expected_rate) < (2.0 ** 32) * 4.0e-4, $sformatf(
          "%s: tim_rate %0d, expected about %0d", label, end_desc.res.tim_rate, $rtoi(expected_rate)
          ));
    rate_gap = absolute(real'(end_desc.res.tim_rate) - real'(model_rate));
    check(rate_gap < (2.0 ** 32) * 1.0e-5, $sformatf(
          "%s: tim_rate %0d, model %0d", label, end_desc.res.tim_rate, model_rate));
    $display("%s: N %0d, %0d chips, %0d of %0d preamble chips used, RMS error vector %.4f", label,
             sc_cycles, out_i.size(), count_used(known), known, rms);
    $display("%s: instants off the chips by %.4f samples RMS, %.4f at worst, %.4f on average",
             label, time_rms, time_worst, time_sum / (counted > 0 ? counted : 1));
    $display("%s: tim_rate %0d, model %0d, generator %0d", label, end_desc.res.tim_rate,
             model_rate, $rtoi(expected_rate));
    burst_id++;
  endtask

  function automatic int count_used(int known);
    int n = 0;
    for (int k = 0; k < known && k < model_used.size(); k++) n += model_used[k];
    return n;
  endfunction

  initial begin
    real kd;
    cfg_value = '0;
    cfg_value.pre_poly = 24'h00B400;
    cfg_value.pre_seed = 24'h00ACE1;
    cfg.cfg = cfg_value;
    in_link.valid = 1'b0;
    in_link.desc_valid = 1'b0;
    in_link.data = '0;
    in_link.desc = '0;
    if (!$value$plusargs("N=%d", sc_cycles)) sc_cycles = 1;
    if ($value$plusargs("PREAMBLE=%d", preamble_len));
    if ($value$plusargs("SYMBOLS=%d", symbols));
    start_desc = '0;
    start_desc.res.slips = 8'd5;
    start_desc.prof.acq.preamble_len = 14'(preamble_len);
    start_desc.prof.carrier.mode = CARRIER_PM;
    start_desc.prof.carrier.sc_cycles = 5'(sc_cycles);

    // Detector gain pi A^2 / 2^12 per sample for the fundamental, and a loop
    // of about 0.01 of the chip rate
    kd = PI * (RAIL_SCALE * AMPLITUDE) * (RAIL_SCALE * AMPLITUDE) / 4096.0;
    start_desc.prof.tim.kp = gain_of(0.02 / kd * (2.0 ** 32));
    start_desc.prof.tim.ki = gain_of(0.0001 / kd * (2.0 ** 32));
    rst_n = 1'b0;
    repeat (5) drive_tick();
    rst_n = 1'b1;
    drive_tick();

    valid_pct = 90;
    ready_pct = 80;
    rate_error_ppm = 100.0;
    seed_error = 0.25;
    index_frac = 40;
    arm_phase = 0.7;
    run_burst("rate +100 ppm", 300);
    repeat (20) drive_tick();

    rate_error_ppm = -150.0;
    seed_error = -0.3;
    index_frac = 190;
    arm_phase = -2.1;
    ready_pct = 50;
    run_burst("rate -150 ppm", 300);

    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
