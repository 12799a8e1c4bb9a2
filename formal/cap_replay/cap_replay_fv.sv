// No ring sample is overwritten before it is replayed, and none is replayed
// twice within a burst. Every window sample carries a tag made of its window
// number and its index in the window, so a replayed beat must be exactly the
// tag of the next index. One watched sample, free but fixed for the run, is
// followed through the ring, so that its acquisition read must be exactly its
// tag while it is stored and zero only once it can no longer be.
module cap_replay_fv
  import bdg_pkg::*;
#(
    parameter int RING_SAMPLES = 8,
    parameter int QUEUE_DEPTH = 2,
    // Windows of up to two laps of the ring, and indices that fit them
    parameter int MAX_WINDOW = 16,
    parameter int WINDOW_LEN_W = 5,
    parameter int TAG_WINDOW_W = 8,
    // Reads reach index 15 + 6
    parameter int WATCH_INDEX_W = 5,
    // The watched read costs depth, so the replay task leaves it out
    parameter bit WATCH = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Control and front end choices
    input logic desc_offer,
    input logic desc_skip,
    input logic fe_valid,
    input logic fe_sow,
    input logic fe_eow,
    input logic fe_cut,

    // Acquisition choices
    input logic                    job_ready,
    input logic                    req_offer,
    input logic [             3:0] req_start,
    input logic [             2:0] req_count,
    input logic                    rd_ready,
    input logic                    res_offer,
    input logic                    res_detect,
    input logic [RING_INDEX_W-1:0] res_index,

    // Replay sink and demapper choices
    input logic                  replay_ready,
    input logic                  replay_desc_ready,
    input logic                  done_valid,
    input logic [BURST_ID_W-1:0] done_burst_id,

    // Watched sample
    input logic [ TAG_WINDOW_W-1:0] watch_window,
    input logic [WATCH_INDEX_W-1:0] watch_index
);

  localparam int TAG_INDEX_W = 2 * SAMPLE_W - 1 - TAG_WINDOW_W;

  bdg_win_if win ();
  bdg_desc_if win_desc ();
  bdg_acq_if acq ();
  bdg_link_if #(.DATA_W($bits(bdg_sample_t))) replay ();
  bdg_done_if done ();
  bdg_evt_if evt ();

  bdg_cap #(
      .RING_SAMPLES(RING_SAMPLES),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .WINDOW_LEN_W(WINDOW_LEN_W)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .win     (win),
      .win_desc(win_desc),
      .acq     (acq),
      .replay  (replay),
      .done    (done),
      .evt     (evt)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Tags are never zero, because the ring returns zeros past a window's end
  function automatic logic [2*SAMPLE_W-1:0] tag(input logic [TAG_WINDOW_W-1:0] window,
                                                input logic [TAG_INDEX_W-1:0] index);
    return {1'b1, window, index};
  endfunction

  // Control: START descriptors with burst ids counting up
  logic [BURST_ID_W-1:0] desc_id;
  logic desc_held;
  logic desc_skip_q;

  always_comb begin
    win_desc.desc = '0;
    win_desc.desc.kind = DESC_START;
    win_desc.desc.burst_id = desc_id;
    win_desc.desc.skip = desc_skip;
    win_desc.valid = rst_n && desc_offer;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_id <= '0;
    end else if (win_desc.valid && win_desc.ready) begin
      desc_id <= desc_id + 1'b1;
    end
    desc_held   <= rst_n && win_desc.valid && !win_desc.ready;
    desc_skip_q <= desc_skip;
  end

  // Windows still to open, as burst ids, oldest first
  logic [3:0][BURST_ID_W-1:0] to_open;
  logic [2:0] to_open_count;
  logic desc_window;

  assign desc_window = win_desc.valid && win_desc.ready && !desc_skip;

  // Front end: sow opens the oldest waiting window, then samples 1, 2 and so
  // on, and eow (or the next sow) closes it. An eow with no window open ends
  // the oldest waiting one empty, and a sow in that clock opens the next one.
  // Window numbers count on through resets, so that a sample left in the RAM
  // from before a reset never matches a later tag
  logic window_open;
  logic [TAG_WINDOW_W-1:0] window_number = '0;
  logic [TAG_INDEX_W-1:0] window_index;
  logic empty_now;
  logic sow_now;
  logic sample_now;
  logic outside_now;
  logic eow_now;
  logic [2:0] opened;
  logic [BURST_ID_W-1:0] sow_id;
  logic [3:0][TAG_WINDOW_W-1:0] window_of;

  always_comb begin
    empty_now = fe_eow && !window_open && to_open_count != '0;
    eow_now = fe_eow && window_open;
    sow_now = fe_valid && fe_sow && to_open_count > 3'(empty_now);
    sample_now = fe_valid && !fe_sow && window_open && !fe_eow;
    outside_now = fe_valid && !fe_sow && !sample_now;
    opened = 3'(empty_now) + 3'(sow_now);
    sow_id = empty_now ? to_open[1] : to_open[0];
    win.valid = rst_n && (sow_now || sample_now || outside_now);
    win.sow = sow_now;
    win.in_win = sow_now || sample_now;
    win.burst_id = sow_id;
    win.eow = rst_n && (eow_now || empty_now);
    win.cut = fe_cut;
    if (sow_now) begin
      win.sample = tag(window_number + TAG_WINDOW_W'(empty_now), '0);
    end else if (sample_now) begin
      win.sample = tag(window_number - 1'b1, window_index + 1'b1);
    end else begin
      // Not a tag, so a stored sample from outside a window never matches
      win.sample = bdg_sample_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      to_open_count <= '0;
      window_open   <= 1'b0;
      window_index  <= '0;
    end else begin
      to_open_count <= to_open_count + 3'(desc_window) - opened;
      for (int k = 0; k < 4; k++) begin
        if (opened == 3'd1 && k < 3) begin
          to_open[k] <= to_open[k+1];
        end else if (opened == 3'd2 && k < 2) begin
          to_open[k] <= to_open[k+2];
        end
      end
      if (desc_window) begin
        to_open[to_open_count-opened] <= desc_id;
      end
      window_number <= window_number + TAG_WINDOW_W'(opened);
      if (empty_now) begin
        window_of[to_open[0][1:0]] <= window_number;
      end
      if (sow_now) begin
        window_open <= 1'b1;
        window_index <= '0;
        window_of[sow_id[1:0]] <= window_number + TAG_WINDOW_W'(empty_now);
      end else begin
        if (eow_now) begin
          window_open <= 1'b0;
        end
        if (sample_now) begin
          window_index <= window_index + 1'b1;
        end
      end
    end
  end

  // Acquisition: one job at a time, up to four reads of up to seven samples
  // each in flight, then a result
  localparam int READS = 4;

  logic job_open;
  bdg_desc_t job_desc;
  logic [TAG_WINDOW_W-1:0] job_window;
  logic [READS-1:0][RING_INDEX_W+1:0] read_next;
  logic [READS-1:0][2:0] read_left;
  logic [2:0] read_count;
  logic read_push;
  logic read_beat;
  logic read_pop;
  logic [3:0] req_start_q;
  logic [2:0] req_count_q;
  logic req_held;
  logic res_held;
  logic res_detect_q;
  logic [RING_INDEX_W-1:0] res_index_q;

  assign acq.job_ready = rst_n && job_ready && !job_open;
  assign acq.req_valid = rst_n && job_open && req_offer && read_count != 3'(READS)
      && req_count != '0;
  assign acq.req_start = RING_INDEX_W'(req_start);
  assign acq.req_count = RING_INDEX_W'(req_count);
  assign acq.rd_ready = rd_ready;
  assign acq.res_valid = rst_n && job_open && res_offer && read_count == '0 && !acq.req_valid;

  assign read_push = acq.req_valid && acq.req_ready;
  assign read_beat = acq.rd_valid && acq.rd_ready;
  assign read_pop = read_beat && read_left[0] == 3'd1;

  always_comb begin
    acq.res_desc = job_desc;
    acq.res_desc.acq.detect = res_detect;
    acq.res_desc.acq.index = res_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      read_count <= '0;
    end else begin
      if (acq.job_valid && acq.job_ready) begin
        job_open   <= 1'b1;
        job_desc   <= acq.job_desc;
        job_window <= window_of[acq.job_desc.burst_id[1:0]];
      end else if (acq.res_valid && acq.res_ready) begin
        job_open <= 1'b0;
      end

      read_count <= read_count + 3'(read_push) - 3'(read_pop);
      if (read_beat) begin
        read_next[0] <= read_next[0] + 1'b1;
        read_left[0] <= read_left[0] - 1'b1;
      end
      if (read_pop) begin
        for (int k = 0; k < READS - 1; k++) begin
          read_next[k] <= read_next[k+1];
          read_left[k] <= read_left[k+1];
        end
      end
      if (read_push) begin
        read_next[read_count-3'(read_pop)] <= (RING_INDEX_W + 2)'(req_start);
        read_left[read_count-3'(read_pop)] <= req_count;
      end
    end
    req_held <= rst_n && acq.req_valid && !acq.req_ready;
    res_held <= rst_n && acq.res_valid && !acq.res_ready;
    res_detect_q <= res_detect;
    res_index_q <= res_index;
    req_start_q <= req_start;
    req_count_q <= req_count;
  end

  // Replay monitor
  logic replay_on;
  logic signed [RING_INDEX_W+1:0] replay_expected;
  logic [TAG_WINDOW_W-1:0] replay_window;
  logic [2*SAMPLE_W-1:0] expected_beat;
  logic signed [RING_INDEX_W+1:0] preamble_start;
  logic signed [RING_INDEX_W+1:0] replay_first_index;

  assign replay.ready = replay_ready;
  assign replay.desc_ready = replay_desc_ready;
  assign done.valid = rst_n && done_valid;
  assign done.burst_id = done_burst_id;
  assign preamble_start = (RING_INDEX_W + 2)'(replay.desc.acq.index)
      - (RING_INDEX_W + 2)'(REPLAY_LEAD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_on <= 1'b0;
    end else if (replay.desc_valid && replay.desc_ready) begin
      replay_on <= replay.desc.kind == DESC_START && !replay.desc.skip;
      replay_expected <= preamble_start;
      replay_first_index <= preamble_start;
      replay_window <= window_of[replay.desc.burst_id[1:0]];
    end else if (replay.valid && replay.ready) begin
      replay_expected <= replay_expected + 1'b1;
    end
  end

  always_comb begin
    if (replay_expected < 0) begin
      expected_beat = '0;
    end else begin
      expected_beat = tag(replay_window, TAG_INDEX_W'(replay_expected));
    end
  end

  // Watched sample. The ring reports a dropped sample on evt.overrun two
  // clocks after it came in (its input register, then the writer's event
  // register), and after a window's first drop every later sample of it is
  // dropped too.
  localparam int OVERRUN_DELAY = 2;

  logic [TAG_WINDOW_W-1:0] watch_window_q;
  logic [WATCH_INDEX_W-1:0] watch_index_q;
  logic watch_in;
  logic watch_here;
  logic watch_ends;
  logic [OVERRUN_DELAY-1:0] watch_in_d = '0;
  logic [OVERRUN_DELAY-1:0] watch_here_d = '0;
  logic watch_seen = 1'b0;
  logic watch_known = 1'b0;
  logic watch_dropped = 1'b0;
  logic watch_early = 1'b0;
  logic watch_overran = 1'b0;
  logic watch_closed = 1'b0;
  logic drop_here;
  logic drop_early;
  logic drop_in;
  logic watch_read;
  logic watch_stored;
  logic watch_gone;

  always_comb begin
    watch_in = (sow_now && window_number + TAG_WINDOW_W'(empty_now) == watch_window)
        || (sample_now && window_number - 1'b1 == watch_window);
    watch_here = watch_in && (sow_now ? WATCH_INDEX_W'(0)
        : WATCH_INDEX_W'(window_index) + 1'b1) == watch_index;
    watch_ends = (window_open && window_number - 1'b1 == watch_window && (eow_now || sow_now))
        || (empty_now && window_number == watch_window);

    // Drop reports: the watched sample, an earlier sample of its window, any
    // sample of its window
    drop_here = evt.overrun && watch_here_d[OVERRUN_DELAY-1];
    drop_in = evt.overrun && watch_in_d[OVERRUN_DELAY-1];
    drop_early = drop_in && !watch_here_d[OVERRUN_DELAY-1] && !watch_known;
  end

  always_ff @(posedge clk) begin
    watch_window_q <= watch_window;
    watch_index_q <= watch_index;
    watch_in_d <= {watch_in_d[OVERRUN_DELAY-2:0], rst_n && watch_in};
    watch_here_d <= {watch_here_d[OVERRUN_DELAY-2:0], rst_n && watch_here};
    if (rst_n && watch_here) begin
      watch_seen <= 1'b1;
    end
    if (watch_here_d[OVERRUN_DELAY-1]) begin
      watch_known <= 1'b1;
    end
    if (drop_here) begin
      watch_dropped <= 1'b1;
    end
    if (drop_early) begin
      watch_early <= 1'b1;
    end
    if (drop_in) begin
      watch_overran <= 1'b1;
    end
    if (rst_n && watch_ends) begin
      watch_closed <= 1'b1;
    end
  end

  // A read of the watched sample is its tag while it is stored. It is zero
  // once it or an earlier sample of its window was dropped, or once its
  // window ended or overran before it came, and it may not be read before
  // one of these is known.
  always_comb begin
    watch_read = acq.rd_valid && job_window == watch_window
        && read_next[0] == (RING_INDEX_W + 2)'(watch_index);
    watch_stored = watch_seen && !watch_dropped && !drop_here && !watch_early && !drop_early;
    watch_gone = !watch_stored && (watch_seen || watch_closed || watch_overran || drop_in);
  end

  // Environment rules
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (WATCH && started) begin
      assume (watch_window == watch_window_q && watch_index == watch_index_q);
    end
    if (started && desc_held) begin
      assume (desc_offer && desc_skip == desc_skip_q);
    end
    if (started && res_held) begin
      assume (res_offer && res_detect == res_detect_q && res_index == res_index_q);
    end
    if (started && req_held) begin
      assume (req_offer && req_start == req_start_q && req_count == req_count_q);
    end
    // A descriptor is taken at least one clock before its window opens
    if (fe_valid && fe_sow) begin
      assume (to_open_count > 3'(empty_now));
    end
    // Windows of at most MAX_WINDOW samples
    assume (!(sample_now && window_index >= TAG_INDEX_W'(MAX_WINDOW - 1)));
    // The preamble index is a window index
    assume (res_index < RING_INDEX_W'(2 ** WINDOW_LEN_W));
  end

  // Release against the replay. The replay's next word is its pending RAM
  // read, or else the word of its reader's next index, which is the window's
  // first word during the lead-in. A release past it, or a write a lap past
  // it, would overwrite a sample before its replay, and this is seen here
  // before a beat comes out wrong.
  localparam int RING_WORDS = RING_SAMPLES / RING_WORD_LANES;
  localparam int WORD_W = $clog2(RING_WORDS) + 1;

  logic replay_needs;
  logic [WORD_W-1:0] replay_next_word;
  logic [WORD_W-1:0] replay_next_ahead;
  logic [WORD_W-1:0] writer_past_replay;

  always_comb begin
    replay_needs = u_dut.replay_ram_request || u_dut.u_replay_reader.active;
    if (u_dut.replay_ram_request) begin
      replay_next_word = u_dut.replay_ram_word;
    end else if (u_dut.u_replay_reader.index < 0) begin
      replay_next_word = u_dut.replay_first;
    end else begin
      replay_next_word = u_dut.replay_first +
          WORD_W'(u_dut.u_replay_reader.index >>> $clog2(RING_WORD_LANES));
    end
    replay_next_ahead  = replay_next_word - u_dut.release_word;
    writer_past_replay = u_dut.writer_ram_word - replay_next_word;
  end

  // The properties
  always_comb begin
    if (rst_n) begin
      // Release and writes behind the replay's next word
      if (replay_needs) begin
        assert (replay_next_ahead <= WORD_W'(RING_WORDS));
        if (u_dut.writer_ram_write) begin
          assert (writer_past_replay < WORD_W'(RING_WORDS));
        end
      end

      // Replay beats: the next index of the burst's own window, or a zero lead-in
      if (replay.valid) begin
        assert (replay_on);
        assert (replay.data == expected_beat);
      end

      // Acquisition reads: the sample asked for, or zero past the stored end
      if (acq.rd_valid) begin
        assert (read_count != '0);
        assert (acq.rd_last == (read_left[0] == 3'd1));
        assert (acq.rd_sample == '0 || acq.rd_sample == tag(
            job_window, TAG_INDEX_W'(read_next[0])
        ));
      end
      if (WATCH && watch_read) begin
        assert (watch_stored || watch_gone);
        assert (acq.rd_sample == (watch_stored ? tag(
            watch_window, TAG_INDEX_W'(watch_index)
        ) : '0));
      end
    end
  end

  // The writer one lap into the burst being replayed, which needs the
  // release to follow the replay's reads, because the replay started in the
  // window's first word
  logic [WORD_W-1:0] write_offset;
  logic lap_write;

  always_comb begin
    write_offset = u_dut.writer_ram_word - u_dut.replay_first;
    lap_write = u_dut.writer_ram_write && replay_on && window_open
        && window_number - 1'b1 == replay_window && write_offset >= WORD_W'(RING_WORDS)
        && replay_first_index < $signed((RING_INDEX_W + 2)'(RING_WORD_LANES));
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (replay.valid && replay.ready && replay_expected == 3);
      cover (evt.overrun);
      cover (watch_read && acq.rd_ready && watch_stored);
      cover (watch_read && acq.rd_ready && watch_seen && !watch_stored);
      cover (watch_read && acq.rd_ready && !watch_seen && watch_closed);
      cover (read_push && read_count != '0 && read_beat);
      cover (empty_now && sow_now);
      cover (lap_write);
      cover (replay.desc_valid && replay.desc.kind == DESC_START && replay.desc.acq.detect
             && replay.desc.skip);
    end
  end

endmodule
