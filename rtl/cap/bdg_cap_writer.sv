// Capture ring writer. It packs window samples four to a RAM word, starts
// every window on a new word and writes a word one clock after it fills,
// ahead of any reader. The ring is judged full on the first sample of each
// word against the release word, and after a window's first dropped sample the
// rest of that window is dropped and counted. A stop from the replay ends the
// storage of the window being written, and its remaining samples are ignored.
module bdg_cap_writer
  import bdg_pkg::*;
#(
    parameter int RING_SAMPLES = 131072,
    parameter int QUEUE_DEPTH = 8,
    parameter int LEN_W = 32,
    localparam int WORD_W = $clog2(RING_SAMPLES / RING_WORD_LANES) + 1,
    localparam int SLOT_W = $clog2(QUEUE_DEPTH),
    localparam int PENDING_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Front-end samples
    bdg_win_if.dst win,

    // Entries waiting for their window, oldest first
    input  logic [PENDING_W-1:0] pending_count,
    input  logic [   SLOT_W-1:0] pending_entry_0,
    input  logic [   SLOT_W-1:0] pending_entry_1,
    output logic [PENDING_W-1:0] pending_pop,

    // Ring state
    input logic [WORD_W-1:0] release_word,
    input logic              stop,
    input logic [SLOT_W-1:0] stop_entry,

    // RAM write, always granted
    output logic                              ram_write,
    output logic        [         WORD_W-1:0] ram_word,
    output bdg_sample_t [RING_WORD_LANES-1:0] ram_data,

    // Window state per entry
    output logic [QUEUE_DEPTH-1:0]             started_set,
    output logic [QUEUE_DEPTH-1:0][WORD_W-1:0] first_word,
    output logic [QUEUE_DEPTH-1:0][ LEN_W-1:0] stored_len,
    output logic [QUEUE_DEPTH-1:0]             final_flag,
    output logic [QUEUE_DEPTH-1:0]             cut_flag,
    output logic [QUEUE_DEPTH-1:0]             overrun_flag,

    // Drop count of one entry
    input  logic [         SLOT_W-1:0] count_entry,
    output logic [OVERRUN_COUNT_W-1:0] count_dropped,

    // Events
    output logic                       evt_overrun,
    output logic [OVERRUN_EVENT_W-1:0] evt_overrun_samples,

    // Debug view for the checker
    output logic [WORD_W-1:0] write_word,
    output logic              window_active,
    output logic [SLOT_W-1:0] window_entry
);

  localparam int LANE_W = $clog2(RING_WORD_LANES);

  typedef enum logic [1:0] {
    WRITER_IDLE,
    WRITER_STORE,
    WRITER_DROP,
    WRITER_DISCARD
  } writer_state_e;

  writer_state_e state;
  logic [SLOT_W-1:0] entry;
  logic [WORD_W-1:0] asm_word;
  logic [LANE_W-1:0] asm_lane;
  bdg_sample_t [RING_WORD_LANES-2:0] asm_data;

  logic write_pending;
  logic [WORD_W-1:0] write_word_q;
  bdg_sample_t [RING_WORD_LANES-1:0] write_data;
  logic [SLOT_W-1:0] write_entry;
  logic [LANE_W:0] write_count;
  logic write_final;

  // Closing the open window
  logic close_now;
  logic cut_now;
  logic stop_now;
  logic flush_now;
  logic [WORD_W-1:0] next_word;
  logic empty_window;

  always_comb begin
    stop_now = stop && (state == WRITER_STORE || state == WRITER_DROP) && stop_entry == entry;
    close_now = win.eow || (win.valid && win.sow && state != WRITER_IDLE);
    cut_now = win.eow ? win.cut : 1'b1;
    flush_now = (stop_now || close_now) && state == WRITER_STORE && asm_lane != '0;
    next_word = asm_word + WORD_W'(flush_now);
    empty_window = win.eow && state == WRITER_IDLE && pending_count != '0;
  end

  // Sample handling after any close in the same clock
  logic open_now;
  logic [SLOT_W-1:0] open_entry;
  logic open_ok;
  logic state_after_close_store;
  logic store_sample;
  logic drop_sample;
  logic word_free;
  logic [WORD_W-1:0] word_distance;

  always_comb begin
    open_entry = empty_window ? pending_entry_1 : pending_entry_0;
    open_ok = empty_window ? pending_count == PENDING_W'(2) : pending_count != '0;
    open_now = win.valid && win.sow && open_ok;
    state_after_close_store = state == WRITER_STORE && !stop_now && !close_now;
    word_distance = next_word - release_word;
    word_free = !word_distance[WORD_W-1];
    store_sample = 1'b0;
    drop_sample = 1'b0;
    if (open_now) begin
      store_sample = word_free;
      drop_sample  = !word_free;
    end else if (win.valid && win.in_win && !win.sow) begin
      if (state_after_close_store) begin
        store_sample = asm_lane != '0 || word_free;
        drop_sample  = asm_lane == '0 && !word_free;
      end else if (state == WRITER_DROP && !stop_now && !close_now) begin
        drop_sample = 1'b1;
      end
    end
  end

  always_comb begin
    pending_pop = '0;
    if (empty_window) begin
      pending_pop = open_now ? PENDING_W'(2) : PENDING_W'(1);
    end else if (open_now) begin
      pending_pop = PENDING_W'(1);
    end
  end

  logic [SLOT_W-1:0] sample_entry;
  logic word_done;
  logic first_drop;

  always_comb begin
    sample_entry = open_now ? open_entry : entry;
    word_done = store_sample && (open_now ? 1'b0 : asm_lane == LANE_W'(RING_WORD_LANES - 1));
    first_drop = drop_sample && (open_now || state == WRITER_STORE);
  end

  // Writer state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WRITER_IDLE;
      entry <= '0;
      asm_word <= '0;
      asm_lane <= '0;
    end else begin
      if (stop_now) begin
        state <= WRITER_DISCARD;
      end
      if (close_now) begin
        state <= WRITER_IDLE;
      end
      asm_word <= next_word;
      if (flush_now || stop_now || close_now) begin
        asm_lane <= '0;
      end
      if (open_now) begin
        entry <= open_entry;
        state <= store_sample ? WRITER_STORE : WRITER_DROP;
      end else if (first_drop) begin
        state <= WRITER_DROP;
      end
      if (store_sample) begin
        asm_lane <= open_now ? LANE_W'(1) : asm_lane + LANE_W'(1);
        if (word_done) begin
          asm_word <= next_word + WORD_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_sample && !word_done) begin
      asm_data[open_now?LANE_W'(0) : asm_lane] <= win.sample;
    end
  end

  // Word write, one clock after the word is complete
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
      write_count   <= '0;
      write_final   <= 1'b0;
      write_entry   <= '0;
    end else begin
      write_pending <= word_done || flush_now;
      if (flush_now) begin
        write_count <= (LANE_W + 1)'(asm_lane);
        write_final <= 1'b1;
        write_entry <= entry;
      end else if (word_done) begin
        write_count <= (LANE_W + 1)'(RING_WORD_LANES);
        write_final <= 1'b0;
        write_entry <= entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_now) begin
      write_word_q <= asm_word;
      for (int lane = 0; lane < RING_WORD_LANES - 1; lane++) begin
        write_data[lane] <= lane < int'(asm_lane) ? asm_data[lane] : '0;
      end
      write_data[RING_WORD_LANES-1] <= '0;
    end else if (word_done) begin
      write_word_q <= asm_word;
      write_data[RING_WORD_LANES-2:0] <= asm_data;
      write_data[RING_WORD_LANES-1] <= win.sample;
    end
  end

  assign ram_write = write_pending;
  assign ram_word  = write_word_q;
  assign ram_data  = write_data;

  // Per-entry window state
  logic final_now;

  always_comb begin
    final_now = (stop_now || close_now) && state == WRITER_STORE && !flush_now;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_flag <= '0;
      cut_flag <= '0;
      overrun_flag <= '0;
      stored_len <= '0;
      first_word <= '0;
    end else begin
      if (write_pending) begin
        stored_len[write_entry] <= stored_len[write_entry] + LEN_W'(write_count);
        if (write_final) begin
          final_flag[write_entry] <= 1'b1;
        end
      end
      if (final_now) begin
        final_flag[entry] <= 1'b1;
      end
      if (close_now && state != WRITER_DISCARD && state != WRITER_IDLE) begin
        cut_flag[entry] <= cut_now;
      end
      if (empty_window) begin
        first_word[pending_entry_0] <= asm_word;
        stored_len[pending_entry_0] <= '0;
        final_flag[pending_entry_0] <= 1'b1;
        cut_flag[pending_entry_0] <= win.cut;
        overrun_flag[pending_entry_0] <= 1'b0;
      end
      if (open_now) begin
        first_word[open_entry] <= next_word;
        stored_len[open_entry] <= '0;
        final_flag[open_entry] <= 1'b0;
        cut_flag[open_entry] <= 1'b0;
        overrun_flag[open_entry] <= 1'b0;
      end
      if (drop_sample) begin
        overrun_flag[sample_entry] <= 1'b1;
        final_flag[sample_entry]   <= 1'b1;
      end
    end
  end

  always_comb begin
    started_set = '0;
    if (empty_window) begin
      started_set[pending_entry_0] = 1'b1;
    end
    if (open_now) begin
      started_set[open_entry] = 1'b1;
    end
  end

  // Drop counts, one clock behind the drops
  logic drop_pending;
  logic drop_first;
  logic [SLOT_W-1:0] drop_entry;
  logic [OVERRUN_COUNT_W-1:0] drop_next;
  logic [QUEUE_DEPTH-1:0][OVERRUN_COUNT_W-1:0] dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_pending <= 1'b0;
      drop_first   <= 1'b0;
      drop_entry   <= '0;
    end else begin
      drop_pending <= drop_sample;
      drop_first   <= open_now;
      drop_entry   <= sample_entry;
    end
  end

  assign drop_next = drop_first ? OVERRUN_COUNT_W'(1) : dropped[drop_entry] + OVERRUN_COUNT_W'(1);

  // An entry opens again only after the replay has popped it, several clocks
  // after its last drop, so a pending add never meets the clear of its entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= '0;
    end else begin
      if (drop_pending) begin
        dropped[drop_entry] <= drop_next;
      end
      if (empty_window) begin
        dropped[pending_entry_0] <= '0;
      end
      if (open_now) begin
        dropped[open_entry] <= '0;
      end
    end
  end

  // Forward the pending add, so that a read in the clock after the last drop
  // sees it.
  assign count_dropped = drop_pending && drop_entry == count_entry ? drop_next :
      dropped[count_entry];

  // Overrun events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_overrun <= 1'b0;
      evt_overrun_samples <= '0;
    end else begin
      evt_overrun <= drop_sample;
      evt_overrun_samples <= OVERRUN_EVENT_W'(drop_sample);
    end
  end

  assign write_word = asm_word;
  assign window_active = state == WRITER_STORE || state == WRITER_DROP;
  assign window_entry = entry;

endmodule
