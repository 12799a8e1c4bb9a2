// Capture ring testbench
module tb_cap;
  import bdg_pkg::*;
  import bdg_cap_tb_pkg::*;

  localparam int RING_SAMPLES = 1024;
  localparam int RING_WORDS = RING_SAMPLES / 4;
  localparam int QUEUE_DEPTH = 8;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  // Words the replay may hold past its presented beat
  localparam int REPLAY_BUFFER_WORDS = 4;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  bdg_win_if win ();
  bdg_desc_if win_desc ();
  bdg_acq_if acq ();
  bdg_link_if #(.DATA_W($bits(bdg_sample_t))) replay ();
  bdg_done_if done ();
  bdg_evt_if evt ();

  bdg_cap #(
      .RING_SAMPLES(RING_SAMPLES),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .win     (win),
      .win_desc(win_desc),
      .acq     (acq),
      .replay  (replay),
      .done    (done),
      .evt     (evt)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string scenario;
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  bit abort = 0;

  cap_burst plan[$];
  cap_window windows[int];
  bdg_desc_t results[int];
  bit desc_accepted[int];
  int replay_order = 0;
  int ends_seen = 0;
  int evt_samples = 0;
  int evt_pulses = 0;
  int end_counts = 0;
  int end_overruns = 0;

  int acq_ready_percent = 70;
  int replay_ready_percent = 70;
  bit replay_stall = 0;
  bit stall_word_end = 0;
  bit start_hold = 0;
  int hold_at = 1 << 30;
  int replaying = -1;
  int done_queue[$];

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cap tb: %s", what);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "cap tb: watchdog after %0d cycles", cycle);
  end

  // Overrun events
  always @(posedge clk) begin
    if (rst_n) begin
      evt_samples <= evt_samples + int'(evt.overrun_samples);
      evt_pulses  <= evt_pulses + int'(evt.overrun);
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic drive_descriptors();
    foreach (plan[k]) begin
      int pause = $urandom_range(2);
      win_desc.valid <= 1'b1;
      win_desc.desc  <= plan[k].start_desc();
      do @(posedge clk); while (!(win_desc.valid && win_desc.ready) && !abort);
      if (abort) break;
      desc_accepted[plan[k].id] = 1;
      // Drop valid only when pausing, because Verilator lost a second
      // assignment to it within the same time step
      if (pause > 0 || k == plan.size() - 1) begin
        win_desc.valid <= 1'b0;
        repeat (pause) @(posedge clk);
      end
    end
  endtask

  // One clock of window output; eow and the next sow may share a clock
  task automatic win_clock(bit valid, bit sow, bit in_win, int id, bdg_sample_t sample, bit eow,
                           bit cut);
    win.valid <= valid;
    win.sow <= sow;
    win.in_win <= in_win;
    win.burst_id <= valid ? 8'(id) : 8'(id + 77);
    win.sample <= valid ? sample : bdg_sample_t'($urandom);
    win.eow <= eow;
    win.cut <= eow ? cut : 1'($urandom);
    @(posedge clk);
  endtask

  task automatic drive_windows();
    bit eow_pending = 0;
    bit cut_pending = 0;
    foreach (plan[k]) begin
      cap_burst burst = plan[k];
      if (abort) break;
      if (burst.skip) continue;
      while (!desc_accepted.exists(
          burst.id
      ) && !abort) begin
        win_clock(0, 0, 0, 0, '0, eow_pending, cut_pending);
        eow_pending = 0;
      end
      if (abort) break;
      for (int gap = 0; gap < burst.gap; gap++) begin
        win_clock(0, 0, 0, 0, '0, eow_pending, cut_pending);
        eow_pending = 0;
      end
      if (burst.empty) begin
        win_clock(0, 0, 0, 0, '0, eow_pending, cut_pending);
        eow_pending = 1;
        cut_pending = burst.cut;
        continue;
      end
      for (int i = 0; i < burst.length && !abort; i++) begin
        while ((i >= hold_at || !chance(
            burst.valid_percent
        )) && !abort) begin
          win_clock(0, 0, i > 0, burst.id, '0, eow_pending, cut_pending);
          eow_pending = 0;
        end
        win_clock(1, i == 0, 1, burst.id, burst.sample(i), eow_pending, cut_pending);
        eow_pending = 0;
        windows[burst.id].sent = i + 1;
      end
      // A sample outside any window, ignored by the ring
      if (chance(30)) win_clock(1, 0, 0, burst.id, burst.sample(9999), 0, 0);
      eow_pending = 1;
      cut_pending = burst.cut;
    end
    win_clock(0, 0, 0, 0, '0, eow_pending, cut_pending);
    win.eow <= 1'b0;
  endtask

  // Acquisition model: check the job, read regions, return the result
  task automatic run_acquisition();
    int jobs = 0;
    int wanted = 0;
    int span;
    foreach (plan[k]) if (!plan[k].skip) wanted++;
    while (jobs < wanted && !abort) begin
      cap_burst  burst;
      cap_window window;
      bdg_desc_t job;
      bdg_desc_t result;
      acq.job_ready <= chance(acq_ready_percent);
      @(posedge clk);
      if (!(acq.job_valid && acq.job_ready)) continue;
      job = acq.job_desc;
      acq.job_ready <= 1'b0;
      burst = null;
      foreach (plan[k]) if (!plan[k].skip && plan[k].id == job.burst_id) burst = plan[k];
      check(burst != null, $sformatf("job for unknown burst %0d", job.burst_id));
      if (burst == null) continue;
      check(job == burst.start_desc(), $sformatf("job descriptor of burst %0d differs", burst.id));
      window = windows[burst.id];
      // Stay within half a ring on windows longer than the ring, which are not
      // stored that far until their replay has started
      span   = burst.length > RING_SAMPLES ? RING_SAMPLES / 2 : burst.length + 8;
      for (int region = 0; region < 3 && !abort; region++) begin
        int start;
        int count;
        case (region)
          0: begin
            start = 0;
            count = burst.length < 40 ? burst.length + 12 : 40;
          end
          1: begin
            start = 0;
            count = burst.length < 40 ? burst.length + 12 : 40;
          end
          default: begin
            start = $urandom_range(span);
            count = 1 + $urandom_range(24);
          end
        endcase
        read_region(window, start, count);
      end
      result = job;
      result.acq.detect = burst.detect;
      result.acq.index = 17'(burst.index);
      result.acq.freq = $urandom;
      result.acq.arrival_time = 64'($urandom);
      result.flags.no_detect = !burst.detect;
      results[burst.id] = result;
      repeat ($urandom_range(20)) @(posedge clk);
      acq.res_valid <= 1'b1;
      acq.res_desc  <= result;
      do @(posedge clk); while (!acq.res_ready && !abort);
      acq.res_valid <= 1'b0;
      jobs++;
    end
    acq.job_ready <= 1'b0;
  endtask

  task automatic read_region(cap_window window, int start, int count);
    int got = 0;
    acq.req_valid <= 1'b1;
    acq.req_start <= 17'(start);
    acq.req_count <= 17'(count);
    do @(posedge clk); while (!acq.req_ready && !abort);
    acq.req_valid <= 1'b0;
    while (got < count && !abort) begin
      acq.rd_ready <= chance(acq_ready_percent);
      @(posedge clk);
      if (acq.rd_valid && acq.rd_ready) begin
        string error_text = window.observe(start + got, acq.rd_sample);
        check(error_text == "", $sformatf("acq read of burst %0d: %s", window.burst.id, error_text
              ));
        check(acq.rd_last == (got == count - 1), $sformatf(
              "acq read of burst %0d: rd_last at %0d of %0d", window.burst.id, got, count));
        got++;
      end
    end
    acq.rd_ready <= 1'b0;
  endtask

  // Replay sink with random ready, and the burst done source
  task automatic run_replay();
    int start_index = 0;
    int beat = 0;
    cap_burst burst;
    cap_window window;
    bdg_desc_t start;
    bit in_burst = 0;
    bit stopped = 0;
    bit one_more = 0;
    while (replay_order < plan.size() && !abort) begin
      replay.desc_ready <= !replay_stall && !(start_hold && !in_burst) && chance(
          replay_ready_percent
      );
      replay.ready <= !replay_stall && !(stall_word_end && (start_index + beat) % 4 == 3) && chance(
          replay_ready_percent
      );
      @(posedge clk);
      if (replay.valid && replay.ready) begin
        string error_text;
        check(in_burst, "replay beat outside a burst");
        // The beat presented when done came is still completed
        check(!stopped || one_more, $sformatf("burst %0d: beat accepted after done", burst.id));
        if (stopped) one_more = 0;
        check(replay.burst_id == 8'(burst.id), "replay beat with the wrong burst id");
        error_text = window.observe(start_index + beat, replay.data);
        check(error_text == "", $sformatf("replay of burst %0d: %s", burst.id, error_text));
        beat++;
        window.beats = beat;
        if (burst.done_after >= 0 && beat == burst.done_after) begin
          done_queue.push_back(int'(burst.id));
          window.done_sent = 1;
        end
      end
      if (in_burst && !stopped && done.valid && done.burst_id == 8'(burst.id)) begin
        stopped  = 1;
        one_more = replay.valid && !replay.ready;
      end
      if (replay.desc_valid && replay.desc_ready) begin
        bdg_desc_t desc = replay.desc;
        if (!in_burst) begin
          burst  = plan[replay_order];
          window = windows[burst.id];
          check(desc.kind == DESC_START, $sformatf("burst %0d: END before START", burst.id));
          check(desc.burst_id == 8'(burst.id), $sformatf(
                "replay order: expected burst %0d got %0d", burst.id, desc.burst_id));
          if (burst.skip) begin
            check(desc == burst.start_desc(), $sformatf("skip START of burst %0d differs", burst.id
                  ));
          end else begin
            bdg_desc_t expected = results[burst.id];
            expected.skip = desc.skip;
            check(desc == expected, $sformatf("START of burst %0d differs from the result", burst.id
                  ));
            check(desc.skip == (!burst.detect || burst.index - REPLAY_LEAD >= burst.length),
                  $sformatf("burst %0d: skip %0d", burst.id, desc.skip));
          end
          start = desc;
          start_index = burst.index - REPLAY_LEAD;
          beat = 0;
          stopped = 0;
          in_burst = 1;
          replaying = int'(burst.id);
        end else begin
          bdg_desc_t expected = start;
          check(desc.kind == DESC_END, $sformatf("burst %0d: second START", burst.id));
          expected.kind = DESC_END;
          expected.flags.overrun = desc.flags.overrun;
          expected.flags.win_cut = desc.flags.win_cut;
          expected.res.overrun_count = desc.res.overrun_count;
          check(desc == expected, $sformatf("END of burst %0d differs from its START", burst.id));
          check(desc.flags.overrun == (desc.res.overrun_count != 0), $sformatf(
                "burst %0d: overrun flag and count disagree", burst.id));
          check(!desc.flags.win_cut || burst.cut, $sformatf(
                "burst %0d: cut flag without cut", burst.id));
          check(!start.skip || beat == 0, $sformatf("burst %0d: data after a skip START", burst.id
                ));
          window.ended = 1;
          window.end_overrun = desc.flags.overrun;
          window.end_overrun_count = int'(desc.res.overrun_count);
          end_counts += int'(desc.res.overrun_count);
          end_overruns += int'(desc.flags.overrun);
          if (!burst.skip) finish_window(window, start_index, beat);
          in_burst  = 0;
          replaying = -1;
          replay_order++;
          ends_seen++;
        end
      end
    end
    replay.desc_ready <= 1'b0;
    replay.ready <= 1'b0;
  endtask

  // Storage checks once a burst has ended
  function automatic void finish_window(cap_window window, int start_index, int beats);
    cap_burst burst = window.burst;
    int full = burst.length - start_index;
    if (!burst.detect) begin
      check(beats == 0, $sformatf("burst %0d: beats without detection", burst.id));
      return;
    end
    if (full < 0) full = 0;
    if (window.end_overrun) begin
      int stored = start_index + beats;
      check(stored % 4 == 0 || window.done_sent, $sformatf(
            "burst %0d: overrun storage ends inside a word (%0d)", burst.id, stored));
      check(stored + window.end_overrun_count <= burst.length, $sformatf(
            "burst %0d: stored %0d plus dropped %0d exceed %0d",
            burst.id,
            stored,
            window.end_overrun_count,
            burst.length
            ));
    end else if (window.done_sent) begin
      check(beats <= burst.done_after + 2, $sformatf(
            "burst %0d: %0d beats after done at %0d", burst.id, beats, burst.done_after));
    end else begin
      check(beats == full, $sformatf("burst %0d: %0d beats, expected %0d", burst.id, beats, full));
    end
  endfunction

  always @(posedge clk) begin
    if (done_queue.size() != 0) begin
      done.valid <= 1'b1;
      done.burst_id <= 8'(done_queue.pop_front());
    end else if (chance(1) && rst_n) begin
      // Stray done naming a burst that is not replaying, which must be ignored
      done.valid <= 1'b1;
      done.burst_id <= chance(50) ? 8'(200 + $urandom_range(50)) : 8'(replay_order - 1);
    end else begin
      done.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Plans
  // ---------------------------------------------------------------------------

  function automatic cap_burst new_burst(int unsigned id);
    cap_burst burst = new(id);
    windows[id] = new(burst);
    plan.push_back(burst);
    return burst;
  endfunction

  task automatic make_random_plan(int count, int first_id);
    for (int k = 0; k < count; k++) begin
      cap_burst burst = new_burst(first_id + k);
      burst.skip = chance(15);
      burst.skip_flags.missed = chance(50);
      burst.skip_flags.config_err = !burst.skip_flags.missed;
      burst.length = 8 + $urandom_range(280);
      burst.gap = chance(30) ? 0 : $urandom_range(30);
      burst.valid_percent = chance(30) ? 100 : 20 + $urandom_range(60);
      burst.cut = chance(20);
      burst.detect = chance(85);
      burst.index = $urandom_range(burst.length > 40 ? 40 : burst.length);
      burst.done_after = chance(30) ? $urandom_range(burst.length) : -1;
      burst.empty = chance(5);
      if (burst.empty) burst.length = 0;
    end
  endtask

  task automatic reset_models();
    plan.delete();
    windows.delete();
    results.delete();
    desc_accepted.delete();
    replay_order = 0;
    replaying = -1;
  endtask

  task automatic idle_inputs();
    win.valid <= 1'b0;
    win.sow <= 1'b0;
    win.in_win <= 1'b0;
    win.eow <= 1'b0;
    win.cut <= 1'b0;
    win.burst_id <= '0;
    win.sample <= '0;
    win_desc.valid <= 1'b0;
    win_desc.desc <= '0;
    acq.job_ready <= 1'b0;
    acq.req_valid <= 1'b0;
    acq.req_start <= '0;
    acq.req_count <= '0;
    acq.rd_ready <= 1'b0;
    acq.res_valid <= 1'b0;
    acq.res_desc <= '0;
    replay.ready <= 1'b0;
    replay.desc_ready <= 1'b0;
  endtask

  task automatic run_plan();
    fork
      drive_descriptors();
      drive_windows();
      run_acquisition();
      run_replay();
    join
  endtask

  // Release after a while so the stalled replay can drain
  task automatic stall_replay(int clocks);
    replay_stall = 1;
    repeat (clocks) @(posedge clk);
    replay_stall = 0;
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    idle_inputs();
    done.valid = 1'b0;
    done.burst_id = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    case (scenario)
      "random": begin
        make_random_plan(40, 0);
        run_plan();
      end
      "touch": begin
        // Windows that touch, some empty, with full-rate samples
        for (int k = 0; k < 12; k++) begin
          cap_burst burst;
          burst = new_burst(k);
          burst.gap = 0;
          burst.length = 10 + 7 * k;
          burst.valid_percent = k % 2 ? 100 : 60;
          burst.index = k % 5;
          burst.cut = k % 3 == 0;
          burst.empty = k == 4 || k == 9;
          if (burst.empty) burst.length = 0;
        end
        run_plan();
      end
      "preamble0": begin
        // Preamble at the first sample after reset, then near the start
        for (int k = 0; k < 4; k++) begin
          cap_burst burst;
          burst = new_burst(k);
          burst.index = k;
          burst.length = 50 + 10 * k;
          burst.gap = k == 0 ? 0 : 3;
          burst.valid_percent = 100;
        end
        run_plan();
      end
      "done_older": begin
        // Done for burst n arrives while window n+1 is being written
        for (int k = 0; k < 5; k++) begin
          cap_burst burst;
          burst = new_burst(k);
          burst.length = 150;
          burst.gap = 0;
          burst.valid_percent = 40;
          burst.index = 10;
          burst.done_after = k % 2 == 0 ? 100 : -1;
        end
        replay_ready_percent = 20;
        run_plan();
        check(end_overruns == 0, "the ring overran, so the case was not reached");
      end
      "skip": begin
        for (int k = 0; k < 16; k++) begin
          cap_burst burst;
          burst = new_burst(k);
          burst.skip = k % 3 != 1;
          burst.skip_flags.missed = k % 2;
          burst.skip_flags.config_err = !burst.skip_flags.missed;
          burst.length = 30;
          burst.detect = k != 7;
        end
        run_plan();
      end
      "overrun": begin
        // Valid gaps, then the replay stalls and window 2 fills the ring
        for (int k = 0; k < 6; k++) begin
          cap_burst burst;
          burst = new_burst(k);
          burst.length = k == 2 ? 900 : 150;
          burst.valid_percent = k < 2 ? 10 : 100;
          burst.gap = k == 3 ? 3000 : 4;
          burst.index = 12;
        end
        replay_stall = 1;
        fork
          run_plan();
          begin
            while (windows[2].sent != 900) @(posedge clk);
            repeat (100) @(posedge clk);
            replay_stall = 0;
          end
        join
        // Windows 0 and 1 take 38 words each, so window 2 keeps 180 words
        check(windows[2].end_overrun_count == 180, $sformatf(
              "window 2 dropped %0d, expected 180", windows[2].end_overrun_count));
        check(windows[2].beats == 720 - 4, $sformatf(
              "window 2 replayed %0d beats, expected 716", windows[2].beats));
        check(end_overruns == 1, $sformatf("%0d windows overran, expected 1", end_overruns));
      end
      "long": begin
        // Windows of several ring laps, replayed faster than they arrive
        for (int k = 0; k < 4; k++) begin
          cap_burst burst;
          burst = new_burst(k);
          burst.length = k % 2 ? 200 + 50 * k : 4 * RING_SAMPLES + 700 * k + 3;
          burst.valid_percent = 50;
          burst.gap = 2;
          burst.index = 5 + 9 * k;
        end
        replay_ready_percent = 90;
        run_plan();
        foreach (plan[k]) begin
          check(windows[k].beats == plan[k].length - (plan[k].index - REPLAY_LEAD), $sformatf(
                "burst %0d: %0d beats of a %0d-sample window", k, windows[k].beats, plan[k].length
                ));
        end
        check(end_overruns == 0 && evt_samples == 0, $sformatf(
              "%0d windows overran, %0d samples dropped", end_overruns, evt_samples));
      end
      "long_overrun": begin
        // The replay of a long window stalls until the writer is a lap ahead
        int stall_at;
        int stalled_index;
        int stored;
        stall_at = 2 * RING_SAMPLES + 101;
        for (int k = 0; k < 3; k++) begin
          cap_burst burst;
          burst = new_burst(k);
          burst.length = k == 1 ? 6 * RING_SAMPLES + 5 : 300;
          burst.valid_percent = 60;
          burst.gap = k == 2 ? 5000 : 3;
          burst.index = 17;
        end
        fork
          run_plan();
          begin
            while (windows[1].beats < stall_at) @(posedge clk);
            replay_stall  = 1;
            stalled_index = plan[1].index - REPLAY_LEAD + windows[1].beats;
            while (windows[1].sent != plan[1].length) @(posedge clk);
            repeat (50) @(posedge clk);
            replay_stall = 0;
          end
        join
        stored = plan[1].index - REPLAY_LEAD + windows[1].beats;
        // Every sample before the stall was read from the RAM, so at least a
        // ring beyond the stall word was kept
        check(stored >= stalled_index / 4 * 4 + RING_SAMPLES, $sformatf(
              "window 1 stored %0d samples, stalled at %0d", stored, stalled_index));
        check(stored < plan[1].length && stored % 4 == 0, $sformatf(
              "window 1 stored %0d of %0d samples", stored, plan[1].length));
        check(windows[1].end_overrun && stored + windows[1].end_overrun_count == plan[1].length,
              $sformatf(
              "window 1 stored %0d and dropped %0d of %0d",
              stored,
              windows[1].end_overrun_count,
              plan[1].length
              ));
        check(end_overruns == 1, $sformatf("%0d windows overran, expected 1", end_overruns));
        check(windows[0].beats == 291 && windows[2].beats == 291, $sformatf(
              "short windows replayed %0d and %0d beats", windows[0].beats, windows[2].beats));
      end
      "margin_start_inside", "margin_start_outside": begin
        // One window of three ring laps after reset, so it starts at word 0 with the release
        // word there. The writer stops at a set count and the replay's START is held until
        // it has. Inside: two words free at START, and S in word 1 so that START releases
        // one word. Outside: the ring filled before START, so the next three samples find
        // no free word, and S in word 0 so that START releases nothing.
        cap_burst burst;
        bit in_margin;
        int target;
        int stored;
        in_margin = scenario == "margin_start_inside";
        burst = new_burst(0);
        burst.length = 3 * RING_SAMPLES;
        burst.valid_percent = 50;
        burst.gap = 2;
        burst.index = REPLAY_LEAD + (in_margin ? 5 : 1);
        replay_ready_percent = 100;
        target = in_margin ? RING_SAMPLES - 8 : RING_SAMPLES + 3;
        hold_at = target;
        start_hold = 1;
        fork
          run_plan();
          begin
            while (windows[0].sent != target) @(posedge clk);
            repeat (100) @(posedge clk);
            check(evt_samples == (in_margin ? 0 : 3), $sformatf(
                  "%0d samples dropped with %0d sent before START, expected %0d",
                  evt_samples,
                  target,
                  in_margin ? 0 : 3
                  ));
            start_hold = 0;
            while (replaying != 0) @(posedge clk);

            // The writer waits a little longer, so the replay reads before the ring fills
            repeat (20) @(posedge clk);
            hold_at = 1 << 30;
          end
        join
        stored = burst.index - REPLAY_LEAD + windows[0].beats;
        if (in_margin) begin
          check(!windows[0].end_overrun && stored == burst.length, $sformatf(
                "window stored %0d of %0d samples, overrun %0d",
                stored,
                burst.length,
                windows[0].end_overrun
                ));
        end else begin
          check(windows[0].end_overrun && stored == RING_SAMPLES, $sformatf(
                "window stored %0d samples, overrun %0d, expected %0d and an overrun",
                stored,
                windows[0].end_overrun,
                RING_SAMPLES
                ));
          check(windows[0].end_overrun_count >= 3 && windows[0].end_overrun_count == evt_samples,
                $sformatf(
                "END counts %0d dropped samples, events %0d",
                windows[0].end_overrun_count,
                evt_samples
                ));
        end
      end
      "margin_mid_inside", "margin_mid_outside", "margin_mid_word_end": begin
        // One window of four ring laps. About a lap in, the replay stalls with beat b
        // presented, and its buffer fills with the word of sample b + 1 and the words after
        // it, which sets the release word. The writer then goes on to nine samples short of
        // a ring beyond the words read (inside) or to three samples past the last word the
        // release allows (outside, and word end, where b is the last sample of its word so
        // that its own word has left the buffer).
        cap_burst burst;
        bit in_margin;
        bit word_end;
        int presented;
        int limit;
        int target;
        int stored;
        in_margin = scenario == "margin_mid_inside";
        word_end = scenario == "margin_mid_word_end";
        burst = new_burst(0);
        burst.length = 4 * RING_SAMPLES;
        burst.valid_percent = 50;
        burst.gap = 2;
        burst.index = REPLAY_LEAD + 6;
        replay_ready_percent = 100;
        fork
          run_plan();
          begin
            while (windows[0].sent < RING_SAMPLES + 101 || replaying != 0) @(posedge clk);
            if (word_end) stall_word_end = 1;
            else replay_stall = 1;
            do @(posedge clk); while (!(replay.valid && !replay.ready));
            replay_stall   = 1;
            stall_word_end = 0;
            repeat (10) @(posedge clk);
            presented = burst.index - REPLAY_LEAD + windows[0].beats;
            check(!word_end || presented % 4 == 3, $sformatf(
                  "beat %0d presented, not the last of its word", presented));
            limit  = 4 * ((presented + 1) / 4 + REPLAY_BUFFER_WORDS) + RING_SAMPLES;
            target = in_margin ? limit - 9 : limit + 3;
            $display("cap tb: beat %0d presented, drops from sample %0d, writer goes to %0d",
                     presented, limit, target);
            check(windows[0].sent < target, $sformatf(
                  "writer at %0d, past the target %0d", windows[0].sent, target));
            hold_at = target;
            while (windows[0].sent != target) @(posedge clk);
            repeat (100) @(posedge clk);
            check(evt_samples == (in_margin ? 0 : 3), $sformatf(
                  "%0d samples dropped with beat %0d presented and %0d sent, expected %0d",
                  evt_samples,
                  presented,
                  target,
                  in_margin ? 0 : 3
                  ));
            replay_stall = 0;
            hold_at = 1 << 30;
          end
        join
        stored = burst.index - REPLAY_LEAD + windows[0].beats;
        if (in_margin) begin
          check(!windows[0].end_overrun && stored == burst.length, $sformatf(
                "window stored %0d of %0d samples, overrun %0d",
                stored,
                burst.length,
                windows[0].end_overrun
                ));
        end else begin
          check(windows[0].end_overrun && stored == limit, $sformatf(
                "window stored %0d samples, overrun %0d, expected %0d and an overrun",
                stored,
                windows[0].end_overrun,
                limit
                ));
          check(windows[0].end_overrun_count >= 3 && windows[0].end_overrun_count == evt_samples,
                $sformatf(
                "END counts %0d dropped samples, events %0d",
                windows[0].end_overrun_count,
                evt_samples
                ));
        end
      end
      "reset": begin
        make_random_plan(14, 0);
        fork
          run_plan();
          begin
            wait (ends_seen == 4);
            repeat ($urandom_range(40)) @(posedge clk);
            abort = 1;
          end
        join_any
        wait (abort);
        rst_n <= 1'b0;
        idle_inputs();
        repeat (5) @(posedge clk);
        // Let the killed processes see abort and return
        wait fork;
        abort = 0;
        reset_models();
        evt_samples = 0;
        evt_pulses = 0;
        end_counts = 0;
        end_overruns = 0;
        ends_seen = 0;
        rst_n <= 1'b1;
        make_random_plan(12, 0);
        plan[0].gap = 0;
        run_plan();
      end
      default: $fatal(1, "cap tb: unknown scenario %s", scenario);
    endcase

    repeat (20) @(posedge clk);
    check(ends_seen == plan.size(), $sformatf("%0d of %0d bursts ended", ends_seen, plan.size()));
    check(evt_samples == end_counts, $sformatf(
          "overrun events %0d, END counts %0d", evt_samples, end_counts));
    check(evt_pulses == evt_samples, $sformatf(
          "overrun clocks %0d, dropped samples %0d", evt_pulses, evt_samples));
    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
