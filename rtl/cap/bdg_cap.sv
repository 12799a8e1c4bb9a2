// Capture ring. Window samples from the front end are packed four to a word
// into one single-port RAM, where the writer always wins and the acquisition
// and replay readers take turns. A queue of windows, one entry per START
// descriptor, hands windows to acquisition in order and replays them in the
// same order once their results are back. Release follows the replay: it moves
// to the replay start when a burst starts, past each word as the replay reader
// takes it from the RAM, and past the window when the burst ends, so the writer
// never overwrites a sample still to be replayed and a window can outrun the
// ring as long as the replay keeps up.
module bdg_cap
  import bdg_pkg::*;
#(
    parameter int RING_SAMPLES = 131072,
    parameter int QUEUE_DEPTH  = 8,
    parameter int WINDOW_LEN_W = 32
) (
    input logic           clk,
    input logic           rst_n,
          bdg_win_if.dst  win,
          bdg_desc_if.dst win_desc,
          bdg_acq_if.cap  acq,
          bdg_link_if.src replay,
          bdg_done_if.cap done,
          bdg_evt_if.cap  evt
);

  localparam int LANE_W = $clog2(RING_WORD_LANES);
  localparam int RING_WORDS = RING_SAMPLES / RING_WORD_LANES;
  localparam int ADDR_W = $clog2(RING_WORDS);
  localparam int WORD_W = ADDR_W + 1;
  localparam int LEN_W = WINDOW_LEN_W;
  localparam int SLOT_W = $clog2(QUEUE_DEPTH);
  localparam int QPTR_W = SLOT_W + 1;
  localparam int INDEX_W = LEN_W + 1;
  localparam int PENDING_W = 2;

  // Queue pointers wrap on their own
  if (QUEUE_DEPTH != (1 << SLOT_W)) begin : g_queue_depth_check
    $fatal(1, "bdg_cap: QUEUE_DEPTH %0d is not a power of two", QUEUE_DEPTH);
  end

  // What control fills in a START descriptor
  typedef struct packed {
    logic [BURST_ID_W-1:0] burst_id;
    logic [ENTRY_W-1:0]    entry;
    logic [PROFILE_W-1:0]  profile;
    logic                  page;
    logic [TIME_W-1:0]     win_time;
    logic                  skip;
    bdg_flags_t            flags;
    bdg_rx_prof_t          prof;
  } entry_desc_t;

  function automatic bdg_desc_t expand(entry_desc_t stored);
    bdg_desc_t desc;
    desc = '0;
    desc.kind = DESC_START;
    desc.burst_id = stored.burst_id;
    desc.entry = stored.entry;
    desc.profile = stored.profile;
    desc.page = stored.page;
    desc.win_time = stored.win_time;
    desc.skip = stored.skip;
    desc.flags = stored.flags;
    desc.prof = stored.prof;
    return desc;
  endfunction

  // ---------------------------------------------------------------------------
  // Window queue
  // ---------------------------------------------------------------------------

  entry_desc_t [QUEUE_DEPTH-1:0] entry_desc;
  logic [QUEUE_DEPTH-1:0] started;
  logic [QPTR_W-1:0] queue_head;
  logic [QPTR_W-1:0] queue_tail;
  logic [QPTR_W-1:0] queue_used;
  logic queue_push;
  logic queue_pop;
  logic [SLOT_W-1:0] head_entry;
  logic [SLOT_W-1:0] tail_entry;

  assign queue_used = queue_tail - queue_head;
  assign head_entry = queue_head[SLOT_W-1:0];
  assign tail_entry = queue_tail[SLOT_W-1:0];
  assign win_desc.ready = rst_n && queue_used != QPTR_W'(QUEUE_DEPTH);
  assign queue_push = win_desc.valid && win_desc.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head <= '0;
      queue_tail <= '0;
    end else begin
      queue_tail <= queue_tail + QPTR_W'(queue_push);
      queue_head <= queue_head + QPTR_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      entry_desc[tail_entry] <= '{
          burst_id: win_desc.desc.burst_id,
          entry: win_desc.desc.entry,
          profile: win_desc.desc.profile,
          page: win_desc.desc.page,
          win_time: win_desc.desc.win_time,
          skip: win_desc.desc.skip,
          flags: win_desc.desc.flags,
          prof: win_desc.desc.prof
      };
    end
  end

  logic [QUEUE_DEPTH-1:0] started_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
    end else begin
      started <= started | started_set;
      if (queue_push) begin
        started[tail_entry] <= 1'b0;
      end
    end
  end

  // Windows waiting for their first sample, and windows waiting for a search
  logic [QUEUE_DEPTH-1:0][SLOT_W-1:0] pending_list;
  logic [QPTR_W-1:0] pending_head;
  logic [QPTR_W-1:0] pending_tail;
  logic [QPTR_W-1:0] pending_used;
  logic [PENDING_W-1:0] pending_pop;
  logic [PENDING_W-1:0] pending_count;
  logic [SLOT_W-1:0] pending_entry_0;
  logic [SLOT_W-1:0] pending_entry_1;

  logic [QUEUE_DEPTH-1:0][SLOT_W-1:0] job_list;
  logic [QPTR_W-1:0] job_head;
  logic [QPTR_W-1:0] job_tail;
  logic job_take;
  logic window_push;

  assign window_push = queue_push && !win_desc.desc.skip;
  assign pending_used = pending_tail - pending_head;
  assign pending_count = pending_used >= QPTR_W'(2) ? PENDING_W'(2) : PENDING_W'(pending_used);
  assign pending_entry_0 = pending_list[pending_head[SLOT_W-1:0]];
  assign pending_entry_1 = pending_list[pending_head[SLOT_W-1:0]+SLOT_W'(1)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_head <= '0;
      pending_tail <= '0;
      job_head <= '0;
      job_tail <= '0;
    end else begin
      pending_tail <= pending_tail + QPTR_W'(window_push);
      pending_head <= pending_head + QPTR_W'(pending_pop);
      job_tail <= job_tail + QPTR_W'(window_push);
      job_head <= job_head + QPTR_W'(job_take);
    end
  end

  always_ff @(posedge clk) begin
    if (window_push) begin
      pending_list[pending_tail[SLOT_W-1:0]] <= tail_entry;
      job_list[job_tail[SLOT_W-1:0]] <= tail_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------

  // Register the window stream once ahead of the writer. The router puts long
  // hold buffers on every input, which leaves too little of the period for the
  // writer's entry select and drop count.
  bdg_win_if win_q ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_q.valid <= 1'b0;
      win_q.sow <= 1'b0;
      win_q.in_win <= 1'b0;
      win_q.burst_id <= '0;
      win_q.eow <= 1'b0;
      win_q.cut <= 1'b0;
    end else begin
      win_q.valid <= win.valid;
      win_q.sow <= win.sow;
      win_q.in_win <= win.in_win;
      win_q.burst_id <= win.burst_id;
      win_q.eow <= win.eow;
      win_q.cut <= win.cut;
    end
  end

  always_ff @(posedge clk) begin
    win_q.sample <= win.sample;
  end

  logic [WORD_W-1:0] release_word;
  logic writer_stop;
  logic writer_ram_write;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_W-1:0] writer_ram_word;
  /* verilator lint_on UNUSEDSIGNAL */
  bdg_sample_t [RING_WORD_LANES-1:0] writer_ram_data;
  logic [QUEUE_DEPTH-1:0][WORD_W-1:0] first_word;
  logic [QUEUE_DEPTH-1:0][LEN_W-1:0] stored_len;
  logic [QUEUE_DEPTH-1:0] final_flag;
  logic [QUEUE_DEPTH-1:0] cut_flag;
  logic [QUEUE_DEPTH-1:0] overrun_flag;
  logic [OVERRUN_COUNT_W-1:0] head_dropped;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_W-1:0] write_word;
  /* verilator lint_on UNUSEDSIGNAL */
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic window_active;
  /* verilator lint_on UNUSEDSIGNAL */
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_W-1:0] window_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  bdg_cap_writer #(
      .RING_SAMPLES(RING_SAMPLES),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .LEN_W       (LEN_W)
  ) u_writer (
      .clk                (clk),
      .rst_n              (rst_n),
      .win                (win_q),
      .pending_count      (pending_count),
      .pending_entry_0    (pending_entry_0),
      .pending_entry_1    (pending_entry_1),
      .pending_pop        (pending_pop),
      .release_word       (release_word),
      .stop               (writer_stop),
      .stop_entry         (head_entry),
      .ram_write          (writer_ram_write),
      .ram_word           (writer_ram_word),
      .ram_data           (writer_ram_data),
      .started_set        (started_set),
      .first_word         (first_word),
      .stored_len         (stored_len),
      .final_flag         (final_flag),
      .cut_flag           (cut_flag),
      .overrun_flag       (overrun_flag),
      .count_entry        (head_entry),
      .count_dropped      (head_dropped),
      .evt_overrun        (evt.overrun),
      .evt_overrun_samples(evt.overrun_samples),
      .write_word         (write_word),
      .window_active      (window_active),
      .window_entry       (window_entry)
  );

  // ---------------------------------------------------------------------------
  // Acquisition jobs, reads and results
  // ---------------------------------------------------------------------------

  logic [SLOT_W-1:0] job_entry;
  logic job_pending;
  logic job_open;
  logic [SLOT_W-1:0] acq_entry;

  assign job_entry = job_list[job_head[SLOT_W-1:0]];
  assign job_pending = job_head != job_tail && started[job_entry];
  assign acq.job_valid = job_pending && !job_open;
  assign acq.job_desc = expand(entry_desc[job_entry]);
  assign job_take = acq.job_valid && acq.job_ready;

  bdg_desc_t result;
  logic result_valid;
  logic result_take;

  assign acq.res_ready = rst_n && !result_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      acq_entry <= '0;
      result_valid <= 1'b0;
    end else begin
      if (job_take) begin
        job_open  <= 1'b1;
        acq_entry <= job_entry;
      end else if (acq.res_valid && acq.res_ready) begin
        job_open <= 1'b0;
      end
      if (acq.res_valid && acq.res_ready) begin
        result_valid <= 1'b1;
      end else if (result_take) begin
        result_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acq.res_valid && acq.res_ready) begin
      result <= acq.res_desc;
    end
  end

  // Window state seen by the readers, one clock old. A stale stored length
  // only makes a reader wait, and it is always paired with its final flag.
  logic [WORD_W-1:0] acq_first;
  logic [LEN_W-1:0] acq_len;
  logic acq_final;
  logic [WORD_W-1:0] replay_first;
  logic [LEN_W-1:0] replay_len;
  logic replay_final;
  logic [SLOT_W-1:0] replay_view_entry;

  always_ff @(posedge clk) begin
    acq_first <= first_word[acq_entry];
    acq_len <= stored_len[acq_entry];
    acq_final <= final_flag[acq_entry];
    replay_first <= first_word[head_entry];
    replay_len <= stored_len[head_entry];
    replay_final <= final_flag[head_entry];
    replay_view_entry <= head_entry;
  end

  logic acq_cmd_ready;
  logic acq_ram_request;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_W-1:0] acq_ram_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic acq_ram_grant;
  bdg_sample_t [RING_WORD_LANES-1:0] ram_rdata;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [INDEX_W-1:0] acq_out_index;
  /* verilator lint_on UNUSEDSIGNAL */
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic acq_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  assign acq.req_ready = job_open && acq_cmd_ready;

  bdg_cap_reader #(
      .RING_SAMPLES(RING_SAMPLES),
      .REPLAY      (1'b0),
      .LEN_W       (LEN_W)
  ) u_acq_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (acq.req_valid && job_open),
      .cmd_ready  (acq_cmd_ready),
      .cmd_start  (INDEX_W'(acq.req_start)),
      .cmd_count  (acq.req_count),
      .stop       (1'b0),
      .first_word (acq_first),
      .stored_len (acq_len),
      .final_flag (acq_final),
      .ram_request(acq_ram_request),
      .ram_word   (acq_ram_word),
      .ram_grant  (acq_ram_grant),
      .ram_rdata  (ram_rdata),
      .out_valid  (acq.rd_valid),
      .out_ready  (acq.rd_ready),
      .out_sample (acq.rd_sample),
      .out_last   (acq.rd_last),
      .out_index  (acq_out_index),
      .idle       (acq_idle)
  );

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    REPLAY_IDLE,
    REPLAY_START,
    REPLAY_DATA,
    REPLAY_STOP,
    REPLAY_END,
    REPLAY_FINAL
  } replay_state_e;

  replay_state_e replay_state;
  bdg_desc_t replay_desc;
  logic replay_has_data;
  logic replay_has_window;
  logic signed [INDEX_W-1:0] replay_start;
  logic signed [INDEX_W-1:0] result_start;
  logic result_negative;
  logic result_stored;
  logic result_past;
  logic view_ok;
  logic head_valid;
  logic head_skip;

  always_comb begin
    head_valid = queue_used != '0;
    head_skip = entry_desc[head_entry].skip;
    view_ok = replay_view_entry == head_entry;
    result_start = INDEX_W'(result.acq.index) - INDEX_W'(REPLAY_LEAD);
    result_negative = result_start[INDEX_W-1];
    result_stored = !result_negative && result_start[INDEX_W-2:0] < (INDEX_W - 1)'(replay_len);
    result_past = !result_negative && !result_stored && replay_final;
    result_take = replay_state == REPLAY_IDLE && head_valid && !head_skip && result_valid &&
        view_ok && (!result.acq.detect || result_negative || result_stored || replay_final);
  end

  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic replay_cmd_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic replay_cmd;
  logic replay_stop;
  logic replay_ram_request;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_W-1:0] replay_ram_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic replay_ram_grant;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [INDEX_W-1:0] replay_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic replay_idle;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic replay_out_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    replay_cmd = replay_state == REPLAY_START && replay.desc_ready && replay_has_data;
    replay_stop = replay_state == REPLAY_DATA && done.valid &&
        done.burst_id == replay_desc.burst_id;
    writer_stop = replay_state == REPLAY_STOP;
    queue_pop = (replay_state == REPLAY_END && replay.desc_ready && !replay_has_window) ||
        (replay_state == REPLAY_FINAL && view_ok && replay_final);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_state <= REPLAY_IDLE;
      replay_has_data <= 1'b0;
      replay_has_window <= 1'b0;
    end else begin
      case (replay_state)
        REPLAY_IDLE: begin
          if (head_valid && head_skip) begin
            replay_state <= REPLAY_START;
            replay_has_data <= 1'b0;
            replay_has_window <= 1'b0;
          end else if (result_take) begin
            replay_state <= REPLAY_START;
            replay_has_data <= result.acq.detect && !result_past;
            replay_has_window <= 1'b1;
          end
        end
        REPLAY_START: begin
          if (replay.desc_ready) begin
            if (replay_has_data) begin
              replay_state <= REPLAY_DATA;
            end else if (replay_has_window) begin
              replay_state <= REPLAY_STOP;
            end else begin
              replay_state <= REPLAY_END;
            end
          end
        end
        REPLAY_DATA: begin
          if (replay_idle) begin
            replay_state <= REPLAY_STOP;
          end
        end
        REPLAY_STOP: begin
          replay_state <= REPLAY_END;
        end
        REPLAY_END: begin
          if (replay.desc_ready) begin
            replay_state <= replay_has_window ? REPLAY_FINAL : REPLAY_IDLE;
          end
        end
        REPLAY_FINAL: begin
          if (queue_pop) begin
            replay_state <= REPLAY_IDLE;
          end
        end
        default: replay_state <= REPLAY_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (replay_state)
      REPLAY_IDLE: begin
        if (head_valid && head_skip) begin
          replay_desc <= expand(entry_desc[head_entry]);
        end else begin
          replay_desc <= result;
          replay_desc.kind <= DESC_START;
          replay_desc.skip <= !result.acq.detect || result_past;
          replay_start <= result_start;
        end
      end
      REPLAY_STOP: begin
        replay_desc.kind <= DESC_END;
        replay_desc.flags.overrun <= replay_desc.flags.overrun || overrun_flag[head_entry];
        replay_desc.flags.win_cut <= replay_desc.flags.win_cut || cut_flag[head_entry];
        replay_desc.res.overrun_count <= head_dropped;
      end
      REPLAY_START: begin
        if (replay.desc_ready && !replay_has_window) begin
          replay_desc.kind <= DESC_END;
        end
      end
      default: begin
      end
    endcase
  end

  assign replay.desc_valid = replay_state == REPLAY_START || replay_state == REPLAY_END;
  assign replay.desc = replay_desc;
  assign replay.burst_id = replay_desc.burst_id;
  assign done.ready = rst_n;

  bdg_cap_reader #(
      .RING_SAMPLES(RING_SAMPLES),
      .REPLAY      (1'b1),
      .LEN_W       (LEN_W)
  ) u_replay_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (replay_cmd),
      .cmd_ready  (replay_cmd_ready),
      .cmd_start  (replay_start),
      .cmd_count  ('0),
      .stop       (replay_stop),
      .first_word (replay_first),
      .stored_len (replay_len),
      .final_flag (replay_final),
      .ram_request(replay_ram_request),
      .ram_word   (replay_ram_word),
      .ram_grant  (replay_ram_grant),
      .ram_rdata  (ram_rdata),
      .out_valid  (replay.valid),
      .out_ready  (replay.ready),
      .out_sample (replay.data),
      .out_last   (replay_out_last),
      .out_index  (replay_index),
      .idle       (replay_idle)
  );

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------

  logic [WORD_W-1:0] start_offset;
  logic [WORD_W-1:0] window_words;
  logic replay_read_done;
  logic [WORD_W-1:0] replay_read_next;

  always_comb begin
    start_offset = replay_start[INDEX_W-1] ? '0 : WORD_W'(replay_start >>> LANE_W);
    window_words = WORD_W'(((LEN_W + 1)'(replay_len) + (LEN_W + 1)'(RING_WORD_LANES - 1)) >> LANE_W);
  end

  // The replay reads each stored word once and in order, so the word after a
  // granted read is its next word. Register the grant first to keep the port
  // arbiter off the release path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_read_done <= 1'b0;
    end else begin
      replay_read_done <= replay_ram_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_ram_grant) begin
      replay_read_next <= replay_ram_word + WORD_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_word <= '0;
    end else if (replay_cmd) begin
      release_word <= replay_first + start_offset;
    end else if (replay_read_done) begin
      release_word <= replay_read_next;
    end else if (queue_pop && replay_state == REPLAY_FINAL) begin
      release_word <= replay_first + window_words;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port: the writer always wins, the readers take turns
  // ---------------------------------------------------------------------------

  logic replay_turn;
  logic ram_enable;
  logic [ADDR_W-1:0] ram_addr;

  always_comb begin
    acq_ram_grant = !writer_ram_write && acq_ram_request && (!replay_ram_request || !replay_turn);
    replay_ram_grant = !writer_ram_write && replay_ram_request && (!acq_ram_request || replay_turn);
    ram_enable = writer_ram_write || acq_ram_grant || replay_ram_grant;
    if (writer_ram_write) begin
      ram_addr = writer_ram_word[ADDR_W-1:0];
    end else if (acq_ram_grant) begin
      ram_addr = acq_ram_word[ADDR_W-1:0];
    end else begin
      ram_addr = replay_ram_word[ADDR_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_turn <= 1'b0;
    end else if (acq_ram_grant) begin
      replay_turn <= 1'b1;
    end else if (replay_ram_grant) begin
      replay_turn <= 1'b0;
    end
  end

  bdg_ram_sp #(
      .DEPTH(RING_WORDS),
      .WIDTH($bits(writer_ram_data))
  ) u_ring (
      .clk  (clk),
      .en   (ram_enable),
      .we   (writer_ram_write),
      .addr (ram_addr),
      .wdata(writer_ram_data),
      .rdata(ram_rdata)
  );

endmodule
