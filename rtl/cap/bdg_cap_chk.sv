// Capture ring checker
module bdg_cap_chk
  import bdg_pkg::*;
#(
    parameter int RING_SAMPLES = 131072,
    parameter int QUEUE_DEPTH = 8,
    parameter int WINDOW_LEN_W = 32,
    localparam int WORD_W = $clog2(RING_SAMPLES / RING_WORD_LANES) + 1,
    localparam int SLOT_W = $clog2(QUEUE_DEPTH),
    localparam int QPTR_W = $clog2(QUEUE_DEPTH) + 1,
    localparam int INDEX_W = WINDOW_LEN_W + 1,
    localparam int PENDING_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Descriptor input
    input logic      win_desc_valid,
    input logic      win_desc_ready,
    input bdg_desc_t win_desc_desc,

    // Acquisition port
    input logic                           job_valid,
    input logic                           job_ready,
    input bdg_desc_t                      job_desc,
    input logic                           req_valid,
    input logic                           req_ready,
    input logic        [RING_INDEX_W-1:0] req_start,
    input logic        [RING_INDEX_W-1:0] req_count,
    input logic                           rd_valid,
    input logic                           rd_ready,
    input bdg_sample_t                    rd_sample,
    input logic                           rd_last,
    input logic                           res_valid,
    input logic                           res_ready,
    input bdg_desc_t                      res_desc,

    // Replay link
    input logic                         replay_valid,
    input logic                         replay_ready,
    input bdg_sample_t                  replay_data,
    input logic        [BURST_ID_W-1:0] replay_burst_id,
    input logic                         replay_desc_valid,
    input logic                         replay_desc_ready,
    input bdg_desc_t                    replay_desc,
    input logic                         done_ready,

    // Internal state
    input logic        [     QPTR_W-1:0] queue_used,
    input logic        [     QPTR_W-1:0] pending_used,
    input logic        [  PENDING_W-1:0] pending_pop,
    input logic        [     WORD_W-1:0] release_word,
    input logic        [     WORD_W-1:0] write_word,
    input logic                          writer_ram_write,
    input logic        [     WORD_W-1:0] writer_ram_word,
    input logic                          acq_ram_grant,
    input logic        [     WORD_W-1:0] acq_ram_word,
    input logic                          replay_ram_grant,
    input logic        [     WORD_W-1:0] replay_ram_word,
    input logic                          replay_ram_request,
    input logic                          replay_reader_active,
    input logic signed [    INDEX_W-1:0] replay_reader_index,
    input logic        [     WORD_W-1:0] replay_first,
    input logic                          acq_busy,
    input logic        [     WORD_W-1:0] acq_first,
    input logic                          replay_cmd,
    input logic signed [    INDEX_W-1:0] replay_start,
    input logic signed [    INDEX_W-1:0] replay_index,
    input logic                          open_now,
    input logic        [ BURST_ID_W-1:0] win_burst_id,
    input logic        [ BURST_ID_W-1:0] open_burst_id,
    input logic                          job_open,
    input logic        [ BURST_ID_W-1:0] job_burst_id,
    input logic        [QUEUE_DEPTH-1:0] started_set,
    input logic                          drop_pending,
    input logic        [     SLOT_W-1:0] drop_entry,
    input logic                          writer_stop,
    input logic        [     SLOT_W-1:0] head_entry
);

  localparam int RING_WORDS = RING_SAMPLES / RING_WORD_LANES;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes: valid held and payload stable until taken
  a_win_desc_hold :
  assert property (win_desc_valid && !win_desc_ready |=> win_desc_valid && $stable(win_desc_desc))
  else $error("cap: win_desc dropped or changed before ready");
  a_job_hold :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job_desc))
  else $error("cap: job dropped or changed before ready");
  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      req_start
  ) && $stable(
      req_count
  ))
  else $error("cap: read request dropped or changed before ready");
  a_rd_hold :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_sample) && $stable(rd_last))
  else $error("cap: read data dropped or changed before ready");
  a_res_hold :
  assert property (res_valid && !res_ready |=> res_valid && $stable(res_desc))
  else $error("cap: result dropped or changed before ready");
  a_replay_hold :
  assert property (replay_valid && !replay_ready |=> replay_valid && $stable(
      replay_data
  ) && $stable(
      replay_burst_id
  ))
  else $error("cap: replay beat dropped or changed before ready");
  a_replay_desc_hold :
  assert property (replay_desc_valid && !replay_desc_ready |=> replay_desc_valid && $stable(
      replay_desc
  ))
  else $error("cap: replay descriptor dropped or changed before ready");
  a_replay_apart :
  assert property (!(replay_valid && replay_desc_valid))
  else $error("cap: replay data and descriptor valid together");
  a_done_ready :
  assert property (rst_n |-> done_ready)
  else $error("cap: done not accepted");
  a_req_count :
  assert property (req_valid |-> req_count != '0)
  else $error("cap: read request with zero count");
  a_replay_known :
  assert property (replay_valid |-> !$isunknown(replay_data))
  else $error("cap: replay beat carries unknown data");
  a_rd_known :
  assert property (rd_valid |-> !$isunknown(rd_sample))
  else $error("cap: acquisition read carries unknown data");

  // Queue bounds
  a_queue_bound :
  assert property (queue_used <= ($clog2(QUEUE_DEPTH) + 1)'(QUEUE_DEPTH))
  else $error("cap: window queue overflow");
  a_pending_bound :
  assert property (pending_used <= queue_used)
  else $error("cap: pending list larger than the queue");
  a_pending_underflow :
  assert property (($clog2(QUEUE_DEPTH) + 1)'(pending_pop) <= pending_used)
  else $error("cap: pending list underflow");

  // Ring invariants
  logic [WORD_W-1:0] write_ahead;
  logic [WORD_W-1:0] written_span;
  logic [WORD_W-1:0] acq_ahead;
  logic [WORD_W-1:0] replay_ahead;

  always_comb begin
    write_ahead = writer_ram_word - release_word;
    written_span = write_word - release_word;
    acq_ahead = acq_ram_word - release_word;
    replay_ahead = replay_ram_word - release_word;
  end

  a_writer_behind :
  assert property (writer_ram_write |-> write_ahead < WORD_W'(RING_WORDS))
  else $error("cap: writer at or past release");
  a_written_span :
  assert property (written_span <= WORD_W'(RING_WORDS))
  else $error("cap: write pointer more than a lap ahead of release");
  a_release_forward :
  assert property ((release_word - $past(release_word)) <= WORD_W'(RING_WORDS))
  else $error("cap: release moved backwards");
  a_acq_in_region :
  assert property (acq_ram_grant |-> acq_ahead < written_span)
  else $error("cap: acquisition read outside the kept region");
  a_replay_in_region :
  assert property (replay_ram_grant |-> replay_ahead < written_span)
  else $error("cap: replay read outside the kept region");

  // Release against the readers. The replay's next word is its pending read, or
  // else the word of the generator's next index (the window's first word during
  // the lead-in). An open job may read its window from the first word on.
  logic replay_needs;
  logic [WORD_W-1:0] replay_next_word;
  logic [WORD_W-1:0] replay_next_ahead;
  logic [WORD_W-1:0] writer_past_replay;
  logic [WORD_W-1:0] acq_first_ahead;

  always_comb begin
    replay_needs = replay_ram_request || replay_reader_active;
    if (replay_ram_request) begin
      replay_next_word = replay_ram_word;
    end else if (replay_reader_index < 0) begin
      replay_next_word = replay_first;
    end else begin
      replay_next_word = replay_first + WORD_W'(replay_reader_index >>> $clog2(RING_WORD_LANES));
    end
    replay_next_ahead = replay_next_word - release_word;
    writer_past_replay = writer_ram_word - replay_next_word;
    acq_first_ahead = acq_first - release_word;
  end

  a_release_replay :
  assert property (replay_needs |-> replay_next_ahead <= WORD_W'(RING_WORDS))
  else $error("cap: release passed the replay's next word");
  a_writer_replay :
  assert property (writer_ram_write && replay_needs |-> writer_past_replay < WORD_W'(RING_WORDS))
  else $error("cap: writer overwrote a word the replay still needs");
  a_release_acq :
  assert property (acq_busy |-> acq_first_ahead <= WORD_W'(RING_WORDS))
  else $error("cap: release passed the window of an open acquisition job");

  // Replay indices rise by one within a burst, so no sample goes out twice
  logic signed [INDEX_W-1:0] expected_index;

  always_ff @(posedge clk) begin
    if (replay_cmd) begin
      expected_index <= replay_start;
    end else if (replay_valid && replay_ready) begin
      expected_index <= expected_index + INDEX_W'(1);
    end
  end

  a_replay_index :
  assert property (replay_valid |-> replay_index == expected_index)
  else $error("cap: replay index skipped or repeated");

  // Window and job order
  a_open_burst :
  assert property (open_now |-> win_burst_id == open_burst_id)
  else $error("cap: window start names another burst than its descriptor");
  a_job_burst :
  assert property (res_valid && job_open |-> res_desc.burst_id == job_burst_id)
  else $error("cap: result for another burst than the job");

  // Delayed drop counts
  a_drop_add_open :
  assert property (drop_pending |-> !started_set[drop_entry])
  else $error("cap: a delayed drop count meets the opening of its entry");
  c_drop_forward :
  cover property (writer_stop && drop_pending && drop_entry == head_entry);

endmodule
