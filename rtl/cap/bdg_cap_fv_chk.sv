// Replayed and read samples, also proved formally: every replay beat is the
// sample that came in at that index of the burst's own window (or a zero
// lead-in before it), so no sample is overwritten before its replay and none
// goes out twice. An acquisition read is the stored sample, or zero once the
// sample was dropped or its window ended or overran before it came. The
// checker keeps a copy of every stored window sample it sees.
module bdg_cap_fv_chk
  import bdg_pkg::*;
#(
    parameter int WINDOW_LEN_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                         win_valid,
    input logic                         win_sow,
    input logic                         win_in_win,
    input logic                         win_eow,
    input logic        [BURST_ID_W-1:0] win_burst_id,
    input bdg_sample_t                  win_sample,
    input logic                         overrun,

    input logic      win_desc_valid,
    input logic      win_desc_ready,
    input bdg_desc_t win_desc,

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

  localparam int INDEX_W = WINDOW_LEN_W + 1;
  localparam logic signed [INDEX_W-1:0] INDEX_ONE = 1;
  localparam logic signed [INDEX_W-1:0] INDEX_LEAD = REPLAY_LEAD;

  // The ring reports a dropped sample two clocks after it came in
  localparam int OVERRUN_DELAY = 2;

  typedef logic [BURST_ID_W+INDEX_W-1:0] key_t;

  // Window samples by burst id and index, and windows that ended or overran
  bdg_sample_t samples[key_t];
  bit ended[logic [BURST_ID_W-1:0]];
  bit overran[logic [BURST_ID_W-1:0]];
  logic [BURST_ID_W-1:0] waiting[$];
  logic [BURST_ID_W-1:0] window_id;
  logic signed [INDEX_W-1:0] window_index;
  logic window_open;
  key_t arrived[OVERRUN_DELAY];
  logic [OVERRUN_DELAY-1:0] arrived_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_index  <= '0;
      window_open   <= 1'b0;
      arrived_valid <= '0;
      samples.delete();
      ended.delete();
      overran.delete();
      waiting.delete();
    end else begin
      // Drops, after their delay. Every later sample of the window is
      // dropped too, also those that came in meanwhile.
      if (overrun && arrived_valid[OVERRUN_DELAY-1]) begin
        for (key_t key = arrived[OVERRUN_DELAY-1]; samples.exists(key); key++) begin
          samples.delete(key);
        end
        overran[arrived[OVERRUN_DELAY-1][INDEX_W+:BURST_ID_W]] = 1'b1;
      end
      for (int k = OVERRUN_DELAY - 1; k > 0; k--) begin
        arrived[k] <= arrived[k-1];
      end
      arrived_valid <= {arrived_valid[OVERRUN_DELAY-2:0], win_valid && (win_sow || win_in_win)};
      arrived[0] <= win_sow ? {win_burst_id, INDEX_W'(0)} : {window_id, window_index};

      // Window ends: eow first, then a sow, which also ends an open window
      if (win_desc_valid && win_desc_ready && win_desc.kind == DESC_START && !win_desc.skip) begin
        waiting.push_back(win_desc.burst_id);
      end
      if (win_eow) begin
        if (window_open) begin
          ended[window_id] = 1'b1;
        end else if (waiting.size() > 0) begin
          ended[waiting.pop_front()] = 1'b1;
        end
      end
      if (win_valid && win_sow) begin
        if (window_open && !win_eow) begin
          ended[window_id] = 1'b1;
        end
        if (waiting.size() > 0) begin
          void'(waiting.pop_front());
        end
        ended.delete(win_burst_id);
        overran.delete(win_burst_id);
        window_open <= 1'b1;
        window_id <= win_burst_id;
        window_index <= INDEX_W'(1);
        samples[{win_burst_id, INDEX_W'(0)}] = win_sample;
      end else begin
        if (win_eow) begin
          window_open <= 1'b0;
        end
        if (win_valid && win_in_win) begin
          window_index <= window_index + INDEX_ONE;
          if (!overran.exists(window_id)) begin
            samples[{window_id, window_index}] = win_sample;
          end
        end
      end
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
  logic read_gone;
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
    read_gone = read_open && !read_known && (ended.exists(job_id) || overran.exists(job_id));
    read_expected = read_known ? samples[{job_id, read_next[0]}] : '0;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); replay_inside_burst :
  assert property (replay_valid |-> replay_on);
  replay_sample_kept :
  assert property (replay_valid |-> known && replay_data == expected);

  // Acquisition reads: the stored sample, or zero once it cannot be stored
  read_requested :
  assert property (acq_rd_valid |-> read_open);
  read_last_flag :
  assert property (acq_rd_valid |-> acq_rd_last == read_final);
  read_sample_kept :
  assert property (acq_rd_valid |-> (read_known || read_gone) && acq_rd_sample == read_expected);

endmodule
