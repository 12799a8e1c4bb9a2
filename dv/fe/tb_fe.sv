// Front-end testbench
module tb_fe;
  import bdg_pkg::*;
  import bdg_fe_tb_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam real PI = 3.14159265358979;
  // Pipeline latency L of the specification
  localparam longint LATENCY = 57;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic s_axis_iq_tvalid;
  logic s_axis_iq_tready;
  logic [31:0] s_axis_iq_tdata;

  bdg_fe_ctl_if ctl ();
  bdg_win_if win ();

  bdg_fe dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_iq_tvalid(s_axis_iq_tvalid),
      .s_axis_iq_tready(s_axis_iq_tready),
      .s_axis_iq_tdata (s_axis_iq_tdata),
      .ctl             (ctl),
      .win             (win)
  );

  string scenario;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("fe tb: %s", what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "fe tb: watchdog after %0d cycles", cycle);
  end

  // Ready follows reset
  always @(posedge clk) begin
    check(s_axis_iq_tready == rst_n, "tready differs from reset state");
  end

  // ---------------------------------------------------------------------------
  // Capture of accepted inputs and emitted outputs
  // ---------------------------------------------------------------------------

  bit capturing = 0;
  int in_i[$];
  int in_q[$];
  longint in_time[$];
  int out_i[$];
  int out_q[$];
  longint out_time[$];
  longint start_time[$];

  always @(posedge clk) begin
    if (capturing && ctl.start) start_time.push_back(cycle);
    if (capturing && s_axis_iq_tvalid && s_axis_iq_tready) begin
      in_i.push_back(int'($signed(s_axis_iq_tdata[15:0])));
      in_q.push_back(int'($signed(s_axis_iq_tdata[31:16])));
      in_time.push_back(cycle);
    end
    if (capturing && win.valid) begin
      out_i.push_back(int'(win.sample.i));
      out_q.push_back(int'(win.sample.q));
      out_time.push_back(cycle);
    end
  end

  task automatic clear_capture();
    in_i.delete();
    in_q.delete();
    in_time.delete();
    out_i.delete();
    out_q.delete();
    out_time.delete();
    start_time.delete();
  endtask

  task automatic idle_ctl();
    ctl.start <= 1'b0;
    ctl.open <= 1'b0;
    ctl.close <= 1'b0;
    ctl.close_cut <= 1'b0;
    ctl.open_id <= '0;
  endtask

  // ---------------------------------------------------------------------------
  // Bit-exact filter runs
  // ---------------------------------------------------------------------------

  function automatic bdg_fe_prof_t random_profile(int ratio, bit halfband);
    bdg_fe_prof_t prof;
    int bits = 0;
    prof = '0;
    prof.cic_ratio = 12'(ratio);
    while ((1 << bits) < ratio) bits++;
    prof.cic_shift  = 6'(5 * bits);
    prof.cic_gain   = 16'(20000 + $urandom_range(40000));
    prof.hb_enable  = halfband;
    prof.agc_hold   = 1'b1;
    prof.agc_target = 12'(1000);
    prof.agc_shift  = 4'(4);
    for (int tap = 0; tap < FIR_HALF_TAPS - 1; tap++) begin
      prof.fir_taps[tap] = 18'(int'($urandom_range(16000)) - 8000);
    end
    prof.fir_taps[FIR_HALF_TAPS-1] = 18'(40000 + $urandom_range(30000));
    return prof;
  endfunction

  // Drain, start a run, feed inputs with gaps, drain, compare with the model
  task automatic filter_run(bdg_fe_prof_t prof, int inputs, int valid_percent, bit reset_before,
                            bit reset_during);
    fe_filter_model model;
    int accepted = 0;
    if (reset_before) begin
      rst_n <= 1'b0;
      s_axis_iq_tvalid <= 1'b1;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end else begin
      s_axis_iq_tvalid <= 1'b0;
      repeat (400) @(posedge clk);
    end
    clear_capture();
    capturing = 1;
    // Start with a sample in the same clock, the first after any reset
    ctl.start <= 1'b1;
    ctl.prof <= prof;
    ctl.doppler <= '0;
    ctl.doppler_rate <= '0;
    while (accepted < inputs) begin
      bit valid = $urandom_range(99) < valid_percent || accepted == 0;
      s_axis_iq_tvalid <= valid;
      s_axis_iq_tdata  <= $urandom;
      @(posedge clk);
      ctl.start <= 1'b0;
      ctl.prof  <= random_profile(3, 1);
      if (valid) accepted++;
      if (reset_during && accepted == inputs / 2) begin
        // Reset in mid-stream: the run restarts with the next start
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        capturing = 0;
        s_axis_iq_tvalid <= 1'b0;
        filter_run(prof, inputs, valid_percent, 0, 0);
        return;
      end
    end
    s_axis_iq_tvalid <= 1'b0;
    repeat (400) @(posedge clk);
    capturing = 0;

    model = new(prof);
    compare_run(prof, model);
  endtask

  // Model the captured inputs and compare every output bit for bit
  task automatic compare_run(bdg_fe_prof_t prof, fe_filter_model model);
    longint expected_i[$];
    longint expected_q[$];
    int mismatches = 0;
    model.run(in_i, expected_i, RAIL_I);
    model.run(in_q, expected_q, RAIL_Q);
    check(out_i.size() == expected_i.size(), $sformatf(
          "R=%0d hb=%0d: %0d outputs, expected %0d",
          prof.cic_ratio,
          prof.hb_enable,
          out_i.size(),
          expected_i.size()
          ));
    foreach (expected_i[n]) begin
      if (n >= out_i.size()) break;
      if (out_i[n] != int'(expected_i[n]) || out_q[n] != int'(expected_q[n])) begin
        mismatches++;
        if (mismatches <= 5) begin
          check(0, $sformatf(
                "R=%0d hb=%0d output %0d: expected %0d,%0d seen %0d,%0d",
                prof.cic_ratio,
                prof.hb_enable,
                n,
                expected_i[n],
                expected_q[n],
                out_i[n],
                out_q[n]
                ));
        end
      end else begin
        checks++;
      end
    end
    check(mismatches == 0, $sformatf(
          "R=%0d hb=%0d: %0d mismatches", prof.cic_ratio, prof.hb_enable, mismatches));
    report_latency(prof);
  endtask

  // Clocks from the input that completes an output to that output
  task automatic report_latency(bdg_fe_prof_t prof);
    int ratio = int'(prof.cic_ratio);
    int per_output = prof.hb_enable ? 2 * ratio : ratio;
    longint latency = -1;
    bit constant = 1;
    foreach (out_time[n]) begin
      int trigger = (n + 1) * per_output - 1;
      if (trigger < in_time.size()) begin
        longint seen = out_time[n] - in_time[trigger];
        if (latency < 0) latency = seen;
        else if (seen != latency) constant = 0;
      end
    end
    check(constant && latency > 0, $sformatf(
          "R=%0d hb=%0d: latency not constant", prof.cic_ratio, prof.hb_enable));
    check(latency == LATENCY, $sformatf(
          "R=%0d hb=%0d: latency %0d clocks, expected %0d",
          prof.cic_ratio,
          prof.hb_enable,
          latency,
          LATENCY
          ));
    $display("fe latency R=%0d hb=%0d L=%0d clocks", prof.cic_ratio, prof.hb_enable, latency);
  endtask

  // ---------------------------------------------------------------------------
  // NCO: floating-point reference of the phase recurrence and the rotation
  // ---------------------------------------------------------------------------

  task automatic nco_run(longint doppler, longint rate, int samples, output real error_dbc);
    bdg_fe_prof_t prof;
    real error_power = 0.0;
    real signal_power = 0.0;
    real worst = 0.0;
    real worst_phase = 0.0;
    longint frequency;
    longint phase = 0;
    int k = 0;
    int amplitude = 30000;
    mailbox #(int) mixer_i = new();
    prof = random_profile(1, 0);
    prof.cic_shift = 0;
    prof.cic_gain = 16'd32768;
    s_axis_iq_tvalid <= 1'b0;
    repeat (100) @(posedge clk);
    ctl.start <= 1'b1;
    ctl.prof <= prof;
    ctl.doppler <= 32'(doppler);
    ctl.doppler_rate <= 32'(rate);
    s_axis_iq_tvalid <= 1'b1;
    s_axis_iq_tdata <= {16'd0, 16'(amplitude)};
    // 56-bit frequency as the specification defines it, in a 64-bit integer
    frequency = doppler <<< 24;
    fork
      begin
        int accepted = 1;
        while (accepted < samples) begin
          bit valid = $urandom_range(99) < 80;
          @(posedge clk);
          ctl.start <= 1'b0;
          s_axis_iq_tvalid <= valid;
          accepted += int'(valid);
        end
        @(posedge clk);
        s_axis_iq_tvalid <= 1'b0;
      end
      begin
        while (k < samples) begin
          @(posedge clk);
          if (dut.u_mixer.out_valid) begin
            real angle = -2.0 * PI * real'(phase) / 4294967296.0;
            real ideal_i = amplitude * 32767.0 / 32768.0 * $cos(angle);
            real ideal_q = amplitude * 32767.0 / 32768.0 * $sin(angle);
            real seen_i = real'(dut.u_mixer.out_i);
            real seen_q = real'(dut.u_mixer.out_q);
            real error = (seen_i - ideal_i) ** 2 + (seen_q - ideal_q) ** 2;
            real float_cycles;
            real measured;
            real phase_error;
            error_power += error;
            signal_power += ideal_i ** 2 + ideal_q ** 2;
            if (error > worst) worst = error;
            // Floating-point phase of a linear chirp against the measured one
            float_cycles = real'(doppler) / 4294967296.0 * k +
                real'(rate) / 72057594037927936.0 * real'(k) * real'(k - 1) / 2.0;
            measured = $atan2(-seen_q, seen_i) / (2.0 * PI);
            phase_error = measured - (float_cycles - $floor(float_cycles));
            phase_error = phase_error - $floor(phase_error + 0.5);
            if (magnitude(phase_error) > worst_phase) worst_phase = magnitude(phase_error);
            phase = (phase + (frequency >>> 24)) & 64'hFFFF_FFFF;
            frequency = ((frequency + rate) <<< 8) >>> 8;
            k++;
          end
        end
      end
    join
    error_dbc = 10.0 * $log10(error_power / signal_power);
    $display(
        "fe nco doppler=%0d rate=%0d: error power %0.1f dBc, worst error %0.2f LSB, worst phase %0.2e cycles",
        doppler, rate, error_dbc, $sqrt(worst), worst_phase);
    check($sqrt(worst) < 4.0, $sformatf("NCO error of %0.2f LSB exceeds 4", $sqrt(worst)));
    // Truncating the frequency to 32 bits costs at most 2^-32 cycles per sample
    check(worst_phase < 1e-4 + samples * 2.4e-10, $sformatf(
          "NCO phase off the floating-point chirp by %0.2e cycles", worst_phase));
    check(error_dbc < -70.0, $sformatf("NCO error power %0.1f dBc above -70", error_dbc));
  endtask

  // ---------------------------------------------------------------------------
  // AGC against a floating-point loop
  // ---------------------------------------------------------------------------

  task automatic agc_run(int amplitude, int target, int shift);
    bdg_fe_prof_t prof;
    real gain = 1.0;
    real level_sum = 0.0;
    int settle_dut = -1;
    int settle_model = -1;
    int window = 64;
    real dut_levels[$];
    real model_levels[$];
    real tau = real'(1 << (12 + shift)) / real'(target);
    int samples = int'(20.0 * tau) + 2000;
    prof = random_profile(1, 0);
    prof.cic_shift = 0;
    prof.cic_gain = 16'd32768;
    prof.fir_taps = '0;
    prof.fir_taps[FIR_HALF_TAPS-1] = 18'd65536;
    prof.agc_hold = 1'b0;
    prof.agc_target = 12'(target);
    prof.agc_shift = 4'(shift);
    s_axis_iq_tvalid <= 1'b0;
    repeat (400) @(posedge clk);
    clear_capture();
    capturing = 1;
    ctl.start <= 1'b1;
    ctl.prof <= prof;
    ctl.doppler <= 32'sd558345748;
    ctl.doppler_rate <= '0;
    for (int k = 0; k < samples; k++) begin
      s_axis_iq_tvalid <= 1'b1;
      s_axis_iq_tdata  <= {16'd0, 16'(amplitude)};
      @(posedge clk);
      ctl.start <= 1'b0;
    end
    s_axis_iq_tvalid <= 1'b0;
    repeat (400) @(posedge clk);
    capturing = 0;

    // Model: constant envelope after the mixer, gain updated per sample
    for (int n = 0; n < out_i.size(); n++) begin
      real angle = 2.0 * PI * 558345748.0 / 4294967296.0 * n;
      real g_i = amplitude * $cos(angle) * 32767.0 / 32768.0;
      real g_q = amplitude * $sin(angle) * 32767.0 / 32768.0;
      real y_i = g_i * gain / 64.0;
      real y_q = g_q * gain / 64.0;
      real level = magnitude(y_i) + magnitude(y_q);
      model_levels.push_back(level);
      gain = gain + gain * (target - level) / real'(1 << (12 + shift));
      dut_levels.push_back(
          real'((out_i[n] < 0 ? -out_i[n] : out_i[n]) + (out_q[n] < 0 ? -out_q[n] : out_q[n])));
    end
    for (int n = window; n < out_i.size(); n++) begin
      real dut_mean = 0.0;
      real model_mean = 0.0;
      for (int j = n - window; j < n; j++) begin
        dut_mean += dut_levels[j] / window;
        model_mean += model_levels[j] / window;
      end
      if (settle_dut < 0 && magnitude(dut_mean - target) < 0.1 * target) settle_dut = n;
      if (settle_model < 0 && magnitude(model_mean - target) < 0.1 * target) settle_model = n;
      if (n == out_i.size() - 1) level_sum = dut_mean;
    end
    $display(
        "fe agc amplitude=%0d target=%0d shift=%0d: settled after %0d samples (model %0d), final level %0.1f",
        amplitude, target, shift, settle_dut, settle_model, level_sum);
    check(settle_dut > 0, "AGC never settled");
    check(magnitude(level_sum - target) < 0.03 * target, $sformatf(
          "AGC final level %0.1f, target %0d", level_sum, target));
    check(magnitude(settle_dut - settle_model) <= 0.25 * settle_model + 16, $sformatf(
          "AGC settling %0d samples, model %0d", settle_dut, settle_model));
  endtask

  // ---------------------------------------------------------------------------
  // Window tags against the rules of the specification
  // ---------------------------------------------------------------------------

  bit tag_open = 0;
  bit tag_pending = 0;
  int tag_id = 0;
  bit expect_eow = 0;
  bit expect_cut = 0;
  int sow_count = 0;
  int eow_count = 0;

  always @(posedge clk) begin
    if (rst_n && (scenario == "windows" || scenario == "window_cut")) begin
      // Outputs of this clock follow the events of the clock before
      check(win.eow == expect_eow, $sformatf("eow %0d, expected %0d", win.eow, expect_eow));
      if (win.eow) check(win.cut == expect_cut, "eow cut flag");
      if (win.valid) begin
        check(win.sow == tag_pending, $sformatf("sow %0d, expected %0d", win.sow, tag_pending));
        check(win.in_win == tag_open, $sformatf("in_win %0d, expected %0d", win.in_win, tag_open));
        if (win.in_win) check(win.burst_id == 8'(tag_id), "burst id on window sample");
        if (win.sow) begin
          tag_pending = 0;
          sow_count++;
        end
      end
      eow_count += int'(win.eow);
      expect_eow = tag_open && (ctl.open || ctl.close || ctl.close_cut);
      expect_cut = ctl.close || ctl.close_cut ? ctl.close_cut : 1'b1;
      if (ctl.close || ctl.close_cut) begin
        tag_open = 0;
        tag_pending = 0;
      end
      if (ctl.open) begin
        tag_open = 1;
        tag_pending = 1;
        tag_id = int'(ctl.open_id);
      end
    end
  end

  task automatic window_run();
    bdg_fe_prof_t prof = random_profile(4, 1);
    int opened = 0;
    int id = 10;
    ctl.start <= 1'b1;
    ctl.prof <= prof;
    ctl.doppler <= '0;
    ctl.doppler_rate <= '0;
    s_axis_iq_tvalid <= 1'b1;
    @(posedge clk);
    ctl.start <= 1'b0;
    // Fill the pipeline so that outputs flow
    repeat (200) @(posedge clk);
    for (int k = 0; k < 3000; k++) begin
      int action = $urandom_range(99);
      s_axis_iq_tvalid <= $urandom_range(99) < 70;
      s_axis_iq_tdata <= $urandom;
      ctl.open <= 1'b0;
      ctl.close <= 1'b0;
      ctl.close_cut <= 1'b0;
      if (action < 2) begin
        // Touching windows
        ctl.close <= 1'b1;
        ctl.close_cut <= 1'($urandom);
        ctl.open <= 1'b1;
        ctl.open_id <= 8'(id++);
        opened++;
      end else if (action < 4) begin
        ctl.open <= 1'b1;
        ctl.open_id <= 8'(id++);
        opened++;
      end else if (action < 6) begin
        ctl.close <= 1'b1;
        ctl.close_cut <= 1'($urandom);
      end else if (action < 7) begin
        ctl.close_cut <= 1'b1;
      end
      @(posedge clk);
    end
    ctl.open  <= 1'b0;
    ctl.close <= 1'b1;
    @(posedge clk);
    ctl.close <= 1'b0;
    repeat (50) @(posedge clk);
    $display("fe windows: %0d opened, %0d sow, %0d eow", opened, sow_count, eow_count);
    check(eow_count == opened, $sformatf("%0d windows opened, %0d eow", opened, eow_count));
    check(sow_count > opened / 2, "too few sow markers");
  endtask

  // Cuts by close_cut alone, as control sends them at the next entry's start
  longint cut_clocks[$];
  longint eow_clocks[$];
  bit eow_cuts[$];
  longint first_sample[int];
  longint last_sample[int];

  always @(posedge clk) begin
    if (rst_n && scenario == "window_cut") begin
      if (ctl.close_cut) cut_clocks.push_back(cycle);
      if (win.eow) begin
        eow_clocks.push_back(cycle);
        eow_cuts.push_back(win.cut);
      end
      if (win.valid && win.in_win) begin
        if (!first_sample.exists(int'(win.burst_id))) first_sample[int'(win.burst_id)] = cycle;
        last_sample[int'(win.burst_id)] = cycle;
      end
    end
  end

  task automatic open_window(int id);
    ctl.open <= 1'b1;
    ctl.open_id <= 8'(id);
    @(posedge clk);
    ctl.open <= 1'b0;
  endtask

  task automatic cut_window(bdg_fe_prof_t prof);
    ctl.start <= 1'b1;
    ctl.prof <= prof;
    ctl.close_cut <= 1'b1;
    @(posedge clk);
    ctl.start <= 1'b0;
    ctl.close_cut <= 1'b0;
  endtask

  // The window ends at the cut clock: its last sample is no later and its eow
  // comes in the next clock with cut set
  function automatic void check_cut(int id, int cut_index, int eow_index, bit cut);
    longint at;
    if (cut_index >= cut_clocks.size() || eow_index >= eow_clocks.size()) begin
      check(0, $sformatf("window %0d: no cut or no eow seen", id));
      return;
    end
    at = cut_clocks[cut_index];
    check(first_sample.exists(id) && first_sample[id] < at, $sformatf(
          "window %0d has no sample before its cut", id));
    check(last_sample.exists(id) && last_sample[id] <= at, $sformatf(
          "window %0d: sample in clock %0d after the cut in clock %0d", id, last_sample[id], at));
    check(eow_clocks[eow_index] == at + 1, $sformatf(
          "window %0d: eow in clock %0d, cut in clock %0d", id, eow_clocks[eow_index], at));
    check(eow_cuts[eow_index] == cut, $sformatf(
          "window %0d: eow cut flag %0d", id, eow_cuts[eow_index]));
  endfunction

  task automatic window_cut_run();
    bdg_fe_prof_t prof = random_profile(4, 1);
    ctl.start <= 1'b1;
    ctl.prof <= prof;
    s_axis_iq_tvalid <= 1'b1;
    @(posedge clk);
    ctl.start <= 1'b0;
    repeat (200) @(posedge clk);

    // Cut in mid-window, and no open after it for a while
    open_window(40);
    repeat (150) @(posedge clk);
    cut_window(prof);
    repeat (400) @(posedge clk);
    check(eow_clocks.size() == 1, $sformatf("%0d eow after a cut with no open", eow_clocks.size()));
    check_cut(40, 0, 0, 1);

    // A later open starts a new window
    open_window(41);
    repeat (150) @(posedge clk);
    check(first_sample.exists(41), "no sample in the window opened after the cut");

    // Cut one clock before the window's own close, which then ends nothing
    cut_window(prof);
    ctl.close <= 1'b1;
    @(posedge clk);
    ctl.close <= 1'b0;
    repeat (100) @(posedge clk);
    check(eow_clocks.size() == 2, $sformatf("%0d eow, expected 2", eow_clocks.size()));
    check_cut(41, 1, 1, 1);

    // Cut and open in one clock, then a plain close
    open_window(42);
    repeat (150) @(posedge clk);
    ctl.close_cut <= 1'b1;
    open_window(43);
    ctl.close_cut <= 1'b0;
    repeat (150) @(posedge clk);
    ctl.close <= 1'b1;
    @(posedge clk);
    ctl.close <= 1'b0;
    repeat (100) @(posedge clk);
    check(eow_clocks.size() == 4, $sformatf("%0d eow, expected 4", eow_clocks.size()));
    check_cut(42, 2, 2, 1);
    check(first_sample.exists(43), "no sample in the window opened with the cut");
    check(eow_clocks.size() == 4 && !eow_cuts[3], "plain close gave a cut flag");
    check(eow_count == 4 && sow_count == 4, $sformatf(
          "%0d sow and %0d eow for 4 windows", sow_count, eow_count));
    $display("fe window cut: cuts in clocks %p, eow in clocks %p", cut_clocks, eow_clocks);
  endtask

  // ---------------------------------------------------------------------------
  // Rail clamps: directed segments landed on the limits with the model
  // ---------------------------------------------------------------------------

  // CIC outputs per segment, and the least clamps each stage, rail and sign must see
  localparam int SEGMENT_OUTPUTS = 128;
  localparam int MIN_CLAMPED = 64;

  int segment[$];
  bit coarse[$];
  int drive_i[$];
  int drive_q[$];
  int clamped[STAGES][2][2];
  int on_limit[STAGES][2][2];
  int one_past[STAGES][2][2];

  function automatic string stage_name(int stage);
    case (stage)
      STAGE_CIC: return "cic";
      STAGE_GAIN: return "gain";
      STAGE_FIR: return "fir";
      STAGE_HALFBAND: return "halfband";
      default: return "output";
    endcase
  endfunction

  function automatic bdg_fe_prof_t clamp_profile(int ratio, bit halfband, int shift, int gain);
    bdg_fe_prof_t prof = '0;
    prof.cic_ratio  = 12'(ratio);
    prof.cic_shift  = 6'(shift);
    prof.cic_gain   = 16'(gain);
    prof.hb_enable  = halfband;
    prof.agc_hold   = 1'b1;
    prof.agc_target = 12'(1000);
    prof.agc_shift  = 4'(4);
    return prof;
  endfunction

  // Every input coarse and zero
  function automatic void blank_segment(int ratio);
    segment.delete();
    coarse.delete();
    repeat (SEGMENT_OUTPUTS * ratio) begin
      segment.push_back(0);
      coarse.push_back(1'b1);
    end
  endfunction

  function automatic void fix_inputs(int first, int last, int value);
    for (int k = first; k <= last; k++) begin
      segment[k] = value;
      coarse[k]  = 1'b0;
    end
  endfunction

  function automatic void set_level(int level, int fine);
    foreach (segment[k]) if (coarse[k] && k != fine) segment[k] = level;
  endfunction

  // Unclamped value of a stage at one output, with the segment run alone
  function automatic longint segment_value(bdg_fe_prof_t prof, stage_e stage, int index);
    fe_filter_model model = new(prof);
    longint outputs[$];
    model.run(segment, outputs);
    if (index >= model.unclamped[stage].size()) $fatal(1, "fe tb: segment too short");
    return model.unclamped[stage][index];
  endfunction

  // Sets the coarse inputs to one level and the fine input to one value so
  // that the stage's unclamped value at index equals the target, or falls one
  // short of it with short_of set. The fine input must raise that value in
  // steps below one, so short_of leaves it just under the next rounding step.
  function automatic void land(bdg_fe_prof_t prof, int fine, stage_e stage, int index,
                               longint target, bit short_of);
    string what = $sformatf(
        "R=%0d hb=%0d %s %0d", prof.cic_ratio, prof.hb_enable, stage_name(stage), target
    );
    int low = 0;
    int high = 65534;
    bit rising;
    longint bottom;
    longint value;

    // Coarse level: the first that reaches the target with the fine input at its top
    segment[fine] = 32767;
    set_level(-32767, fine);
    bottom = segment_value(prof, stage, index);
    set_level(32767, fine);
    rising = segment_value(prof, stage, index) >= bottom;
    set_level(rising ? 32767 : -32767, fine);
    if (segment_value(prof, stage, index) < target) begin
      check(0, $sformatf("%s: target out of reach", what));
      return;
    end
    while (low < high) begin
      int middle = (low + high) / 2;
      set_level(rising ? middle - 32767 : 32767 - middle, fine);
      if (segment_value(prof, stage, index) >= target) high = middle;
      else low = middle + 1;
    end
    set_level(rising ? low - 32767 : 32767 - low, fine);

    // Fine input: the first value that reaches the target
    segment[fine] = -32767;
    value = segment_value(prof, stage, index);
    if (value > target || (value == target && short_of)) begin
      check(0, $sformatf("%s: fine input cannot span a coarse step", what));
      return;
    end
    low  = -32767;
    high = 32767;
    while (low < high) begin
      int middle = low + (high - low) / 2;
      segment[fine] = middle;
      if (segment_value(prof, stage, index) >= target) high = middle;
      else low = middle + 1;
    end
    segment[fine] = short_of ? low - 1 : low;
    value = segment_value(prof, stage, index);
    check(value == (short_of ? target - 1 : target), $sformatf(
          "%s: landed on %0d%s", what, value, short_of ? " short of it" : ""));
  endfunction

  // The positive segment leads on I and the negative one on Q
  function automatic void add_pair(int positive[$], int negative[$]);
    foreach (positive[k]) drive_i.push_back(positive[k]);
    foreach (negative[k]) drive_i.push_back(negative[k]);
    foreach (negative[k]) drive_q.push_back(negative[k]);
    foreach (positive[k]) drive_q.push_back(positive[k]);
  endfunction

  function automatic void add_full_scale(int ratio);
    int positive[$];
    blank_segment(ratio);
    set_level(32767, -1);
    positive = segment;
    set_level(-32768, -1);
    add_pair(positive, segment);
  endfunction

  function automatic void add_random(int ratio);
    int first[$];
    blank_segment(ratio);
    foreach (segment[k]) segment[k] = int'($signed(16'($urandom)));
    first = segment;
    foreach (segment[k]) segment[k] = int'($signed(16'($urandom)));
    add_pair(first, segment);
  endfunction

  // Lands one output of a segment on a positive and on a negative target.
  // The fine input sits where the value depends on it alone through a small tap
  function automatic void add_landing(bdg_fe_prof_t prof, stage_e stage, longint positive_target,
                                      longint negative_target);
    int ratio = int'(prof.cic_ratio);
    int last = SEGMENT_OUTPUTS - 1;
    int fine;
    int index = last;
    int positive[$];
    if (stage == STAGE_CIC || stage == STAGE_GAIN) begin
      // Newest input of the last CIC output
      fine = SEGMENT_OUTPUTS * ratio - 1;
    end else if (stage == STAGE_FIR || !prof.hb_enable) begin
      // CIC output at the last FIR output's oldest tap
      fine = (last - 32) * ratio + ratio - 1;
    end else begin
      // FIR output at the last halfband output's newest tap, through the centre tap
      fine  = (last - 16) * ratio + ratio - 1;
      index = SEGMENT_OUTPUTS / 2 - 1;
    end
    blank_segment(int'(prof.cic_ratio));
    land(prof, fine, stage, index, positive_target, 0);
    positive = segment;
    blank_segment(int'(prof.cic_ratio));
    land(prof, fine, stage, index, negative_target, 0);
    add_pair(positive, segment);
  endfunction

  // A clamped CIC output that reaches the final filter through taps summing
  // to one or more, with the final value landed next to an output rounding
  // step, so a clamp one off its limit moves the output. The positions assume
  // R = 2 and an FIR with only its centre tap and, with the halfband off, a
  // small tap at each end.
  function automatic void add_visible_clamp(bdg_fe_prof_t prof, int burst_level, bit short_of);
    int last = SEGMENT_OUTPUTS - 1;
    int positive[$];
    for (int sign = 0; sign < 2; sign++) begin
      int level = sign == SIGN_POSITIVE ? burst_level : -burst_level;
      // Final values one below an output rounding step. The step at 131,040
      // is hidden by the output clamp, so the positive side takes the one below.
      longint target = sign == SIGN_POSITIVE ? 130976 : -131040;
      blank_segment(int'(prof.cic_ratio));
      if (prof.hb_enable) begin
        // CIC output feeding the halfband's centre tap, and the fine input's own CIC output
        fix_inputs(2 * (last - 29) - 4, 2 * (last - 29) + 1, level);
        fix_inputs(2 * (last - 16) - 4, 2 * (last - 16), 0);
        land(prof, 2 * (last - 16) + 1, STAGE_HALFBAND, SEGMENT_OUTPUTS / 2 - 1, target, short_of);
      end else begin
        // CIC output at the FIR's centre tap, the rest at rest but the newest
        fix_inputs(0, 2 * last - 5, 0);
        fix_inputs(2 * (last - 16) - 4, 2 * (last - 16) + 1, level);
        land(prof, 2 * last + 1, STAGE_FIR, last, target, short_of);
      end
      if (sign == SIGN_POSITIVE) positive = segment;
    end
    add_pair(positive, segment);
  endfunction

  // Drain, start, feed the directed inputs with gaps, drain, compare, tally
  task automatic directed_run(bdg_fe_prof_t prof, int valid_percent);
    fe_filter_model model;
    int accepted = 0;
    s_axis_iq_tvalid <= 1'b0;
    repeat (400) @(posedge clk);
    clear_capture();
    capturing = 1;
    ctl.start <= 1'b1;
    ctl.prof <= prof;
    ctl.doppler <= '0;
    ctl.doppler_rate <= '0;
    while (accepted < drive_i.size()) begin
      bit valid = $urandom_range(99) < valid_percent || accepted == 0;
      s_axis_iq_tvalid <= valid;
      s_axis_iq_tdata  <= valid ? {16'(drive_q[accepted]), 16'(drive_i[accepted])} : $urandom;
      @(posedge clk);
      ctl.start <= 1'b0;
      ctl.prof  <= random_profile(3, 1);
      if (valid) accepted++;
    end
    s_axis_iq_tvalid <= 1'b0;
    repeat (400) @(posedge clk);
    capturing = 0;

    check(in_i.size() == drive_i.size(), $sformatf(
          "%0d inputs accepted, %0d driven", in_i.size(), drive_i.size()));
    model = new(prof);
    compare_run(prof, model);
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int rail = 0; rail < 2; rail++) begin
        for (int sign = 0; sign < 2; sign++) begin
          clamped[stage][rail][sign] += model.clamped[stage][rail][sign];
          on_limit[stage][rail][sign] += model.on_limit[stage][rail][sign];
          one_past[stage][rail][sign] += model.one_past[stage][rail][sign];
        end
      end
    end
    drive_i.delete();
    drive_q.delete();
  endtask

  task automatic saturation_runs();
    bdg_fe_prof_t prof;
    int pm_taps[FIR_HALF_TAPS] = '{
        -101,
        -161,
        283,
        603,
        -585,
        -1568,
        1006,
        3393,
        -1511,
        -6622,
        2036,
        12450,
        -2499,
        -25068,
        2818,
        82492,
        128212
    };

    // R = 2, halfband off: CIC, gain, FIR and output limits
    prof = clamp_profile(2, 0, 1, 33792);
    prof.fir_taps[16] = 18'(65536);
    prof.fir_taps[15] = 18'(8192);
    prof.fir_taps[0] = 18'(512);
    add_full_scale(int'(prof.cic_ratio));
    add_random(int'(prof.cic_ratio));
    add_landing(prof, STAGE_CIC, 131071, -131072);
    add_landing(prof, STAGE_CIC, 131072, -131073);
    add_landing(prof, STAGE_GAIN, 131071, -131072);
    add_landing(prof, STAGE_GAIN, 131072, -131073);
    add_landing(prof, STAGE_FIR, 131071, -131072);
    add_landing(prof, STAGE_FIR, 131072, -131073);
    add_landing(prof, STAGE_OUTPUT, 2047, -2048);
    add_landing(prof, STAGE_OUTPUT, 2048, -2048);
    directed_run(prof, 100);

    // R = 1, halfband on: halfband and output limits behind a single FIR tap
    prof = clamp_profile(1, 1, 0, 65535);
    prof.fir_taps[16] = 18'(131071);
    add_full_scale(int'(prof.cic_ratio));
    add_random(int'(prof.cic_ratio));
    add_landing(prof, STAGE_HALFBAND, 131071, -131072);
    add_landing(prof, STAGE_HALFBAND, 131072, -131073);
    add_landing(prof, STAGE_OUTPUT, 2047, -2048);
    add_landing(prof, STAGE_OUTPUT, 2048, -2048);
    directed_run(prof, 70);

    // R = 3, halfband on, PM taps: CIC and gain limits
    prof = clamp_profile(3, 1, 5, 40000);
    foreach (pm_taps[tap]) prof.fir_taps[tap] = 18'(pm_taps[tap]);
    add_full_scale(int'(prof.cic_ratio));
    add_random(int'(prof.cic_ratio));
    add_landing(prof, STAGE_CIC, 131071, -131072);
    add_landing(prof, STAGE_CIC, 131072, -131073);
    add_landing(prof, STAGE_GAIN, 131071, -131072);
    add_landing(prof, STAGE_GAIN, 131072, -131073);
    directed_run(prof, 50);

    // R = 1, halfband off: FIR and output limits with an FIR gain of four
    prof = clamp_profile(1, 0, 0, 65535);
    prof.fir_taps[16] = 18'(131071);
    prof.fir_taps[15] = 18'(65536);
    prof.fir_taps[0] = 18'(512);
    add_full_scale(int'(prof.cic_ratio));
    add_random(int'(prof.cic_ratio));
    add_landing(prof, STAGE_FIR, 131071, -131072);
    add_landing(prof, STAGE_FIR, 131072, -131073);
    add_landing(prof, STAGE_OUTPUT, 2047, -2048);
    add_landing(prof, STAGE_OUTPUT, 2048, -2048);
    directed_run(prof, 80);

    // Clamped values that reach the output: CIC with unity gain, gain, then FIR
    prof = clamp_profile(2, 0, 0, 32768);
    prof.fir_taps[16] = 18'(65536);
    prof.fir_taps[0] = 18'(512);
    add_visible_clamp(prof, 32767, 1);
    add_visible_clamp(prof, 32767, 0);
    directed_run(prof, 90);
    prof.cic_gain = 16'(49152);
    add_visible_clamp(prof, 3000, 1);
    add_visible_clamp(prof, 3000, 0);
    directed_run(prof, 90);
    prof = clamp_profile(2, 1, 0, 32768);
    prof.fir_taps[16] = 18'(131071);
    add_visible_clamp(prof, 32767, 1);
    add_visible_clamp(prof, 32767, 0);
    directed_run(prof, 90);

    // Every clamp reached on both rails and signs. At unity AGC the output
    // cannot fall below -2,048, so only its negative limit itself is required.
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int rail = 0; rail < 2; rail++) begin
        $display("fe clamps %s %s: clamped %0d+ %0d-, on the limit %0d+ %0d-, one past %0d+ %0d-",
                 stage_name(stage), rail == RAIL_I ? "I" : "Q",
                 clamped[stage][rail][SIGN_POSITIVE], clamped[stage][rail][SIGN_NEGATIVE],
                 on_limit[stage][rail][SIGN_POSITIVE], on_limit[stage][rail][SIGN_NEGATIVE],
                 one_past[stage][rail][SIGN_POSITIVE], one_past[stage][rail][SIGN_NEGATIVE]);
        for (int sign = 0; sign < 2; sign++) begin
          string where = $sformatf(
              "%s %s %s", stage_name(stage), rail == RAIL_I ? "I" : "Q", sign == 0 ? "+" : "-"
          );
          check(on_limit[stage][rail][sign] >= 1, $sformatf("%s: no value on the limit", where));
          if (stage != STAGE_OUTPUT || sign == SIGN_POSITIVE) begin
            check(clamped[stage][rail][sign] >= MIN_CLAMPED, $sformatf(
                  "%s: %0d clamped, expected %0d or more",
                  where,
                  clamped[stage][rail][sign],
                  MIN_CLAMPED
                  ));
            check(one_past[stage][rail][sign] >= 1, $sformatf(
                  "%s: no value one past the limit", where));
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // AGC loop: bit-exact runs against the AGC model
  // ---------------------------------------------------------------------------

  localparam int SQUARE_LEVEL = 30000;

  // Idle clocks before each driven sample, and the runs started on them
  int drive_gap[$];
  int run_first[$];
  int run_lead[$];
  bdg_fe_prof_t run_prof[$];

  longint expect_i[$];
  longint expect_q[$];
  longint expect_time[$];
  longint expect_gain[$];
  longint expect_input[$];
  int expect_run[$];
  longint skip_from[$];
  longint skip_to[$];

  function automatic void clear_schedule();
    drive_i.delete();
    drive_q.delete();
    drive_gap.delete();
    run_first.delete();
    run_lead.delete();
    run_prof.delete();
    expect_i.delete();
    expect_q.delete();
    expect_time.delete();
    expect_gain.delete();
    expect_input.delete();
    expect_run.delete();
    skip_from.delete();
    skip_to.delete();
  endfunction

  // One sample every 2 to 4 clocks, or mostly every 2 when dense
  function automatic void add_sample(int value_i, int value_q, bit dense = 0);
    drive_i.push_back(value_i);
    drive_q.push_back(value_q);
    if (dense && $urandom_range(3) != 0) drive_gap.push_back(1);
    else drive_gap.push_back($urandom_range(dense ? 2 : 1, 3));
  endfunction

  function automatic void add_run(bdg_fe_prof_t prof);
    run_first.push_back(drive_i.size());
    run_prof.push_back(prof);
    run_lead.push_back(-1);
  endfunction

  function automatic bdg_fe_prof_t agc_profile(int ratio, int gain, int target, int shift);
    bdg_fe_prof_t prof = '0;
    prof.cic_ratio = 12'(ratio);
    prof.cic_gain = 16'(gain);
    prof.fir_taps[FIR_HALF_TAPS-1] = 18'(65536);
    prof.agc_target = 12'(target);
    prof.agc_shift = 4'(shift);
    return prof;
  endfunction

  // Drive the schedule on one continuous input, then drain. A start comes in
  // the clock of the run's first sample or in an idle clock before it.
  task automatic drive_runs();
    int run = 0;
    s_axis_iq_tvalid <= 1'b0;
    repeat (400) @(posedge clk);
    clear_capture();
    capturing = 1;
    foreach (drive_i[k]) begin
      bit starts;
      starts = run < run_first.size() && run_first[run] == k;
      if (starts) run_lead[run] = $urandom_range(0, drive_gap[k]);
      for (int idle = drive_gap[k]; idle >= 0; idle--) begin
        bit start_now;
        start_now = starts && idle == run_lead[run];
        s_axis_iq_tvalid <= idle == 0;
        s_axis_iq_tdata <= idle == 0 ? {16'(drive_q[k]), 16'(drive_i[k])} : $urandom;
        ctl.start <= start_now;
        ctl.prof <= start_now ? run_prof[run] : random_profile(3, 1);
        @(posedge clk);
      end
      if (starts) run++;
    end
    ctl.start <= 1'b0;
    s_axis_iq_tvalid <= 1'b0;
    repeat (400) @(posedge clk);
    capturing = 0;
    check(in_i.size() == drive_i.size(), $sformatf(
          "%0d inputs accepted, %0d driven", in_i.size(), drive_i.size()));
  endtask

  // Model one run of the captured inputs and queue its outputs. Output n
  // leaves LATENCY clocks after the input that completes it.
  function automatic fe_agc_model model_agc_run(int run);
    bdg_fe_prof_t prof = run_prof[run];
    fe_filter_model filters = new(prof);
    fe_agc_model agc = new(prof);
    int first = run_first[run];
    int last = run + 1 < run_first.size() ? run_first[run+1] : in_i.size();
    int per_output = prof.hb_enable ? 2 * int'(prof.cic_ratio) : int'(prof.cic_ratio);
    int inputs_i[$];
    int inputs_q[$];
    longint stage_i[$];
    longint stage_q[$];
    longint unused[$];
    for (int k = first; k < last; k++) begin
      inputs_i.push_back(in_i[k]);
      inputs_q.push_back(in_q[k]);
    end
    filters.run(inputs_i, unused, RAIL_I);
    stage_i = filters.agc_input;
    filters.run(inputs_q, unused, RAIL_Q);
    stage_q = filters.agc_input;
    foreach (stage_i[n]) begin
      longint clock = in_time[first+(n+1)*per_output-1] + LATENCY;
      longint value_i;
      longint value_q;
      agc.step(stage_i[n], stage_q[n], clock, value_i, value_q);
      expect_i.push_back(value_i);
      expect_q.push_back(value_q);
      expect_time.push_back(clock);
      expect_gain.push_back(agc.scales[n]);
      expect_input.push_back(stage_i[n]);
      expect_run.push_back(run);
    end
    return agc;
  endfunction

  // Every output against the model, with its clock. Outputs that leave
  // inside a skipped range of clocks, after skip_from and before skip_to, are
  // left out on both sides.
  function automatic bit skipped(longint clock);
    foreach (skip_from[range]) begin
      if (clock > skip_from[range] && clock < skip_to[range]) return 1;
    end
    return 0;
  endfunction

  function automatic void compare_agc(string what);
    int mismatches = 0;
    int first_run = -1;
    int expected[$];
    int seen[$];
    foreach (expect_i[n]) if (!skipped(expect_time[n])) expected.push_back(n);
    foreach (out_i[n]) if (!skipped(out_time[n])) seen.push_back(n);
    check(seen.size() == expected.size(), $sformatf(
          "%s: %0d outputs compared, expected %0d", what, seen.size(), expected.size()));
    foreach (expected[index]) begin
      int n = expected[index];
      int m;
      if (index >= seen.size()) break;
      m = seen[index];
      if (out_i[m] != int'(expect_i[n]) || out_q[m] != int'(expect_q[n]) ||
          out_time[m] != expect_time[n]) begin
        mismatches++;
        if (first_run < 0) first_run = expect_run[n];
        if (mismatches <= 5) begin
          check(0, $sformatf(
                "%s run %0d output %0d: expected %0d,%0d in clock %0d at gain %0d, seen %0d,%0d in clock %0d",
                what,
                expect_run[n],
                n,
                expect_i[n],
                expect_q[n],
                expect_time[n],
                expect_gain[n],
                out_i[m],
                out_q[m],
                out_time[m]
                ));
        end
      end else begin
        checks++;
      end
    end
    check(mismatches == 0, $sformatf(
          "%s: %0d mismatches of %0d outputs, first in run %0d",
          what,
          mismatches,
          expected.size(),
          first_run
          ));
  endfunction

  // Zeros until the gain reaches its ceiling, then a full-scale square wave
  // that drives the gain down faster than the lagging step can follow. The
  // zero runs are long enough for the gain to climb from the floor at the
  // slowest rate. At agc_shift 2 the step lags enough only with outputs
  // mostly two clocks apart, so those runs are dense.
  task automatic agc_floor_run(int target, int shift, output int negative_sums);
    localparam int SQUARES = 2;
    fe_agc_model agc;
    real rise;
    bit dense = shift >= 2;
    int peaks = 0;
    rise = $ln(1.0 + real'(target) / real'(1 << (12 + shift)));
    clear_schedule();
    add_run(agc_profile(1, 32768, target, shift));
    for (int square = 0; square < SQUARES; square++) begin
      int zeros;
      int sign;
      zeros = 24 + int'((square == 0 ? $ln(16.0) : $ln(4096.0)) / rise);
      sign  = $urandom_range(1) ? 1 : -1;
      repeat (zeros) add_sample(0, 0, dense);
      for (int half = 0; half < 8; half++) begin
        int length;
        length = $urandom_range(20, 80);
        repeat (length) add_sample(sign * SQUARE_LEVEL, sign * SQUARE_LEVEL, dense);
        sign = -sign;
      end
    end
    drive_runs();
    agc = model_agc_run(0);
    compare_agc($sformatf("agc floor target=%0d shift=%0d", target, shift));

    // Gain at the ceiling when the wave reaches the AGC
    for (int n = 1; n < expect_input.size(); n++) begin
      if (expect_input[n] != 0 && expect_input[n-1] == 0 && agc.gains[n] == AGC_GAIN_MAX &&
          expect_gain[n] == AGC_GAIN_MAX) begin
        peaks++;
      end
    end
    negative_sums = agc.negative_sums;
    $display(
        "fe agc floor target=%0d shift=%0d: %0d outputs, %0d floor clamps (%0d from a negative sum), %0d ceiling clamps, %0d of %0d waves from the ceiling",
        target, shift, expect_i.size(), agc.floor_clamps, agc.negative_sums, agc.ceiling_clamps,
        peaks, SQUARES);
    check(peaks == SQUARES, $sformatf(
          "agc floor target=%0d shift=%0d: %0d of %0d waves from the ceiling",
          target,
          shift,
          peaks,
          SQUARES
          ));
  endtask

  task automatic agc_floor_runs();
    int shifts[8] = '{2, 0, 1, 2, 2, 1, 0, 2};
    int negative_sums[3] = '{0, 0, 0};
    foreach (shifts[run]) begin
      int count;
      int target;
      target = shifts[run] >= 2 ? $urandom_range(400, 800) : $urandom_range(400, 1800);
      agc_floor_run(target, shifts[run], count);
      negative_sums[shifts[run]] += count;
    end
    $display(
        "fe agc floor: floor clamps from a negative sum %0d, %0d and %0d at agc_shift 0, 1 and 2",
        negative_sums[0], negative_sums[1], negative_sums[2]);
    foreach (negative_sums[shift]) begin
      check(negative_sums[shift] >= 4, $sformatf(
            "%0d floor clamps from a negative sum at agc_shift %0d, expected 4 or more",
            negative_sums[shift],
            shift
            ));
    end
  endtask

  // Runs back to back on one continuous input, every second one with the
  // restart profile and the others with the same profile or a random one.
  // Each restart comes while the old run's outputs are still in the pipeline.
  // The front end applies a new profile to the old run's samples still in its
  // pipeline, so where the profiles differ the old run's outputs after the
  // start are not compared.
  task automatic agc_restart_runs();
    localparam int RUNS = 160;
    int amplitudes[4] = '{300, 2000, 8000, 32767};
    bdg_fe_prof_t restart = agc_profile(2, 16384, 349, 3);
    bit same[RUNS];
    longint first_clock[RUNS];
    longint last_clock[RUNS];
    int gaps[int];
    string histogram = "";
    int near_same = 0;
    int near = 0;
    int at_seven = 0;
    int beyond = 0;
    int in_flight = 0;
    clear_schedule();
    for (int run = 0; run < RUNS; run++) begin
      bdg_fe_prof_t prof;
      int amplitude;
      int length;
      amplitude = amplitudes[$urandom_range(3)];
      prof = restart;
      if (run % 2 == 0 && $urandom_range(1)) begin
        prof = random_profile($urandom_range(1, 3), 1'($urandom_range(1)));
        prof.agc_hold = $urandom_range(7) == 0;
        prof.agc_target = 12'($urandom_range(100, 3000));
        prof.agc_shift = 4'($urandom_range(0, 6));
      end
      same[run] = run > 0 && prof == run_prof[run-1];
      add_run(prof);
      length = $urandom_range(40, 160);
      repeat (length) begin
        int value_i;
        int value_q;
        value_i = int'($urandom_range(2 * amplitude)) - amplitude;
        value_q = int'($urandom_range(2 * amplitude)) - amplitude;
        add_sample(value_i, value_q);
      end
    end
    drive_runs();
    check(start_time.size() == RUNS, $sformatf("%0d starts, %0d given", start_time.size(), RUNS));

    for (int run = 0; run < RUNS; run++) begin
      int outputs;
      outputs = expect_i.size();
      void'(model_agc_run(run));
      first_clock[run] = expect_time[outputs];
      last_clock[run]  = expect_time[$];
      if (run > 0 && !same[run] && run < start_time.size()) begin
        skip_from.push_back(start_time[run]);
        skip_to.push_back(first_clock[run]);
      end
    end
    compare_agc("agc restart");

    // Clocks from the old run's last output to the new run's first
    for (int run = 1; run < RUNS; run++) begin
      int gap;
      gap = int'(first_clock[run] - last_clock[run-1]);
      if (last_clock[run-1] > in_time[run_first[run]]) in_flight++;
      if (gaps.exists(gap)) gaps[gap]++;
      else gaps[gap] = 1;
      if (gap < 7) begin
        near++;
        if (same[run]) near_same++;
      end else if (gap == 7) begin
        at_seven++;
      end else begin
        beyond++;
      end
    end
    foreach (gaps[gap]) histogram = {histogram, $sformatf(" %0d:%0d", gap, gaps[gap])};
    $display("fe agc restart: %0d restarts, %0d with old outputs after the new start", RUNS - 1,
             in_flight);
    $display(
        "fe agc restart: clocks from the old run's last output to the new run's first, with counts:%s",
        histogram);
    $display("fe agc restart: %0d under 7 clocks (%0d with the same profile), %0d at 7, %0d over",
             near, near_same, at_seven, beyond);
    check(in_flight == RUNS - 1, $sformatf(
          "%0d of %0d restarts with old outputs in the pipeline", in_flight, RUNS - 1));
    check(near >= 20 && near_same >= 10 && at_seven >= 3 && beyond >= 3, $sformatf(
          "restart gaps: %0d under 7 clocks (%0d with the same profile), %0d at 7, %0d over",
          near,
          near_same,
          at_seven,
          beyond
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  initial begin
    real spur;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "filters";
    idle_ctl();
    ctl.prof <= '0;
    ctl.doppler <= '0;
    ctl.doppler_rate <= '0;
    s_axis_iq_tvalid <= 1'b0;
    s_axis_iq_tdata <= '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (scenario)
      "filters": begin
        filter_run(random_profile(1, 0), 600, 100, 0, 0);
        filter_run(random_profile(1, 1), 600, 60, 0, 0);
        filter_run(random_profile(5, 1), 1500, 80, 0, 0);
        filter_run(random_profile(16, 0), 2000, 50, 0, 0);
        filter_run(random_profile(3, 1), 900, 90, 1, 0);
        filter_run(random_profile(7, 0), 1400, 70, 0, 1);
      end
      "filters_wide": begin
        filter_run(random_profile(2048, 0), 2048 * 40, 100, 0, 0);
        filter_run(random_profile(100, 1), 100 * 100, 100, 0, 0);
      end
      "nco": begin
        nco_run(64'sd123456789, 0, 4000, spur);
        nco_run(-64'sd987654321, 64'sd400000000, 4000, spur);
        nco_run(64'sd2147483000, -64'sd1000000000, 4000, spur);
      end
      "agc": begin
        agc_run(6000, 1000, 4);
        agc_run(20000, 1500, 3);
        agc_run(2000, 400, 2);
      end
      "windows": window_run();
      "window_cut": window_cut_run();
      "saturation": saturation_runs();
      "agc_floor": agc_floor_runs();
      "agc_restart": agc_restart_runs();
      default: $fatal(1, "fe tb: unknown scenario %s", scenario);
    endcase

    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
