// Replayed samples, also proved formally: every replay beat is the sample
// that came in at that index of the burst's own window (or a zero lead-in
// before it), so no sample is overwritten before its replay and none goes
// out twice. The checker keeps a copy of every window sample it sees.
module bdg_cap_fv_chk
  import bdg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         win_valid,
    input logic                         win_sow,
    input logic                         win_in_win,
    input logic        [BURST_ID_W-1:0] win_burst_id,
    input bdg_sample_t                  win_sample,

    input logic        replay_valid,
    input logic        replay_ready,
    input bdg_sample_t replay_data,
    input logic        replay_desc_valid,
    input logic        replay_desc_ready,
    input bdg_desc_t   replay_desc,

    input logic                           acq_job_valid,
    input logic                           acq_job_ready,
    input logic        [  BURST_ID_W-1:0] acq_job_burst_id,
    input logic                           acq_req_valid,
    input logic                           acq_req_ready,
    input logic        [RING_INDEX_W-1:0] acq_req_start,
    input logic        [RING_INDEX_W-1:0] acq_req_count,
    input logic                           acq_rd_valid,
    input logic                           acq_rd_ready,
    input bdg_sample_t                    acq_rd_sample,
    input logic                           acq_rd_last
);

  localparam int INDEX_W = RING_INDEX_W + 2;
  localparam logic signed [INDEX_W-1:0] INDEX_ONE = 1;
  localparam logic signed [INDEX_W-1:0] INDEX_LEAD = REPLAY_LEAD;

  // Window samples by burst id and index
  bdg_sample_t samples[logic [BURST_ID_W+INDEX_W-1:0]];
  logic [BURST_ID_W-1:0] window_id;
  logic signed [INDEX_W-1:0] window_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_index <= '0;
    end else if (win_valid && win_sow) begin
      window_id <= win_burst_id;
      window_index <= INDEX_W'(1);
      samples[{win_burst_id, INDEX_W'(0)}] = win_sample;
    end else if (win_valid && win_in_win) begin
      window_index <= window_index + INDEX_ONE;
      samples[{window_id, window_index}] = win_sample;
    end
  end

  // Replay position
  logic replay_on;
  logic [BURST_ID_W-1:0] replay_id;
  logic signed [INDEX_W-1:0] replay_index;
  logic known;
  bdg_sample_t expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_on <= 1'b0;
    end else if (replay_desc_valid && replay_desc_ready) begin
      replay_on <= replay_desc.kind == DESC_START && !replay_desc.skip;
      replay_id <= replay_desc.burst_id;
      replay_index <= signed'(INDEX_W'(replay_desc.acq.index)) - INDEX_LEAD;
    end else if (replay_valid && replay_ready) begin
      replay_index <= replay_index + INDEX_ONE;
    end
  end

  always_comb begin
    known = 1'b1;
    expected = '0;
    if (replay_index >= 0) begin
      known = samples.exists({replay_id, replay_index});
      if (known) begin
        expected = samples[{replay_id, replay_index}];
      end
    end
  end

  // Acquisition reads in flight, oldest first
  logic [BURST_ID_W-1:0] job_id;
  logic signed [INDEX_W-1:0] read_next[$];
  int read_left[$];
  logic read_open;
  logic read_final;
  logic read_known;
  bdg_sample_t read_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_next.delete();
      read_left.delete();
    end else begin
      if (acq_job_valid && acq_job_ready) begin
        job_id <= acq_job_burst_id;
      end
      if (acq_rd_valid && acq_rd_ready && read_next.size() > 0) begin
        if (read_left[0] <= 1) begin
          void'(read_next.pop_front());
          void'(read_left.pop_front());
        end else begin
          read_next[0] = read_next[0] + INDEX_ONE;
          read_left[0] = read_left[0] - 1;
        end
      end
      if (acq_req_valid && acq_req_ready) begin
        read_next.push_back(INDEX_W'(acq_req_start));
        read_left.push_back(int'(acq_req_count));
      end
    end
  end

  always_comb begin
    read_open = read_next.size() > 0;
    read_final = read_open && read_left[0] == 1;
    read_known = read_open && samples.exists({job_id, read_next[0]});
    read_expected = read_known ? samples[{job_id, read_next[0]}] : '0;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); replay_inside_burst :
  assert property (replay_valid |-> replay_on);
  replay_sample_kept :
  assert property (replay_valid |-> known && replay_data == expected);

  // Acquisition reads: the sample asked for, or zero past the stored end
  read_requested :
  assert property (acq_rd_valid |-> read_open);
  read_last_flag :
  assert property (acq_rd_valid |-> acq_rd_last == read_final);
  read_sample_kept :
  assert property (acq_rd_valid |-> acq_rd_sample == '0
                   || (read_known && acq_rd_sample == read_expected));

endmodule
