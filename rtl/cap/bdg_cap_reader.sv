// Capture ring reader, used for the acquisition port and for the replay. A
// generator walks the requested sample indices a word at a time and issues one
// RAM read per stored word, or a zero item for indices before the window or
// past its final stored end. Items go through a small FIFO whose credit covers
// the arbitration wait, and an unpacker sends one sample per clock. Stored
// words are read only once the writer has committed them, so an open window is
// followed a whole word behind.
module bdg_cap_reader
  import bdg_pkg::*;
#(
    parameter int RING_SAMPLES = 131072,
    // 1: run until the stored samples end or stop, 0: exactly cmd_count samples
    parameter bit REPLAY = 1'b0,
    parameter int FIFO_DEPTH = 4,
    parameter int LEN_W = 32,
    localparam int WORD_W = $clog2(RING_SAMPLES / RING_WORD_LANES) + 1,
    localparam int INDEX_W = LEN_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Command
    input  logic                           cmd_valid,
    output logic                           cmd_ready,
    input  logic signed [     INDEX_W-1:0] cmd_start,
    input  logic        [RING_INDEX_W-1:0] cmd_count,
    input  logic                           stop,

    // Window being read
    input logic [WORD_W-1:0] first_word,
    input logic [ LEN_W-1:0] stored_len,
    input logic              final_flag,

    // RAM port through the arbiter
    output logic                              ram_request,
    output logic        [         WORD_W-1:0] ram_word,
    input  logic                              ram_grant,
    input  bdg_sample_t [RING_WORD_LANES-1:0] ram_rdata,

    // Samples out
    output logic                      out_valid,
    input  logic                      out_ready,
    output bdg_sample_t               out_sample,
    output logic                      out_last,
    output logic signed [INDEX_W-1:0] out_index,
    output logic                      idle
);

  localparam int LANE_W = $clog2(RING_WORD_LANES);
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int PTR_W = $clog2(FIFO_DEPTH);

  // Item FIFO pointers wrap on their own
  if (FIFO_DEPTH != (1 << PTR_W)) begin : g_fifo_depth_check
    $fatal(1, "bdg_cap_reader: FIFO_DEPTH %0d is not a power of two", FIFO_DEPTH);
  end

  typedef struct packed {
    logic                      read;
    logic [LANE_W-1:0]         lane_first;
    logic [LANE_W-1:0]         lane_last;
    logic                      last;
    logic signed [INDEX_W-1:0] index;
  } item_t;

  // Generator
  logic                           active;
  logic signed [     INDEX_W-1:0] index;
  logic        [RING_INDEX_W-1:0] remaining;

  logic                           negative;
  logic                           at_or_past_end;
  logic                           stored;
  logic                           past_final;
  logic        [        LANE_W:0] to_word_end;
  logic        [         LEN_W:0] ahead;
  logic        [        LANE_W:0] take;
  logic                           last_item;
  logic                           make_item;
  logic                           finish;
  item_t                          next_item;
  logic        [      WORD_W-1:0] next_word;

  always_comb begin
    negative = index[INDEX_W-1];
    at_or_past_end = !negative && index[INDEX_W-2:0] >= (INDEX_W - 1)'(stored_len);
    stored = !negative && !at_or_past_end;
    past_final = at_or_past_end && final_flag;
    to_word_end = (LANE_W + 1)'(RING_WORD_LANES) - (LANE_W + 1)'(index[LANE_W-1:0]);
    ahead = (LEN_W + 1)'(stored_len) - (LEN_W + 1)'(index[INDEX_W-2:0]);
    take = to_word_end;
    last_item = 1'b0;
    if (REPLAY) begin
      if (stored && final_flag && ahead < (LEN_W + 1)'(to_word_end)) begin
        take = ahead[LANE_W:0];
      end
    end else if (remaining <= RING_INDEX_W'(to_word_end)) begin
      take = remaining[LANE_W:0];
      last_item = 1'b1;
    end
    make_item = active && (stored || negative || (past_final && !REPLAY));
    finish = active && REPLAY && past_final;
    next_item.read = stored;
    next_item.lane_first = index[LANE_W-1:0];
    next_item.lane_last = index[LANE_W-1:0] + take[LANE_W-1:0] - LANE_W'(1);
    next_item.last = last_item;
    next_item.index = index;
    next_word = first_word + WORD_W'(index >>> LANE_W);
  end

  // Request register
  logic request_valid;
  item_t request_item;
  logic [WORD_W-1:0] request_word;
  logic request_move;
  logic stage_valid;
  item_t stage_item;
  logic [COUNT_W-1:0] fifo_count;
  logic credit;
  logic load_request;

  always_comb begin
    request_move = request_valid && (!request_item.read || ram_grant);
    credit = int'(fifo_count) + int'(stage_valid) + int'(request_valid) < FIFO_DEPTH;
    load_request = make_item && credit && (!request_valid || request_move) && !stop;
    cmd_ready = rst_n && !active;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      request_valid <= 1'b0;
      stage_valid <= 1'b0;
    end else if (stop) begin
      active <= 1'b0;
      request_valid <= 1'b0;
      stage_valid <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        active <= 1'b1;
      end else if (load_request) begin
        active <= !last_item;
      end else if (finish) begin
        active <= 1'b0;
      end
      if (load_request) begin
        request_valid <= 1'b1;
      end else if (request_move) begin
        request_valid <= 1'b0;
      end
      stage_valid <= request_move;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      index <= cmd_start;
      remaining <= cmd_count;
    end else if (load_request) begin
      index <= index + INDEX_W'(take);
      remaining <= remaining - RING_INDEX_W'(take);
    end
    if (load_request) begin
      request_item <= next_item;
      request_word <= next_word;
    end
    if (request_move) begin
      stage_item <= request_item;
    end
  end

  assign ram_request = request_valid && request_item.read;
  assign ram_word = request_word;

  // Item FIFO, data captured as the RAM answers
  item_t [FIFO_DEPTH-1:0] fifo_item;
  bdg_sample_t [FIFO_DEPTH-1:0][RING_WORD_LANES-1:0] fifo_data;
  logic [PTR_W-1:0] write_pointer;
  logic [PTR_W-1:0] read_pointer;
  logic pop;

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      fifo_item[write_pointer] <= stage_item;
      fifo_data[write_pointer] <= stage_item.read ? ram_rdata : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      write_pointer <= '0;
      read_pointer <= '0;
      fifo_count <= '0;
    end else begin
      if (stage_valid) begin
        write_pointer <= write_pointer + PTR_W'(1);
      end
      if (pop) begin
        read_pointer <= read_pointer + PTR_W'(1);
      end
      fifo_count <= fifo_count + COUNT_W'(stage_valid) - COUNT_W'(pop);
    end
  end

  // Unpacker
  // The read flag is not needed once the data is in the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  item_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fresh;
  logic [LANE_W-1:0] lane;
  logic [LANE_W-1:0] lane_q;
  logic load_out;

  always_comb begin
    head = fifo_item[read_pointer];
    lane = fresh ? head.lane_first : lane_q;
    load_out = fifo_count != '0 && (!out_valid || out_ready) && !stop;
    pop = load_out && lane == head.lane_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      fresh  <= 1'b1;
      lane_q <= '0;
    end else if (load_out) begin
      fresh  <= pop;
      lane_q <= lane + LANE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load_out) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_out) begin
      out_sample <= fifo_data[read_pointer][lane];
      out_last   <= head.last && pop;
      out_index  <= head.index + INDEX_W'(lane - head.lane_first);
    end
  end

  assign idle = !active && !request_valid && !stage_valid && fifo_count == '0 && !out_valid;

endmodule
