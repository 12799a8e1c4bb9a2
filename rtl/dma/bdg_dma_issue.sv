// DMA issuer. It takes buffered records in order, checks that each one fits
// whole between its ring's issue pointer and the tail, moves the issue
// pointer past it, and then cuts it into INCR bursts of up to 16 beats that
// stop at the record end, the ring end and every 4 KB boundary. The fit
// check is three pipeline stages and is simply repeated while it fails.
module bdg_dma_issue
  import bdg_pkg::*;
#(
    parameter int ADDR_W = 40,
    parameter int BUF_COUNT_W = 10
) (
    input logic clk,
    input logic rst_n,

    // Ring settings
    input logic [1:0][       ADDR_W-1:0] base,
    input logic [1:0][RING_OFFSET_W-1:0] size,
    input logic [1:0][RING_OFFSET_W-1:0] tail,
    input logic [1:0][RING_OFFSET_W-1:0] head,

    // Next record in the buffer
    input  logic                        rec_pending,
    input  bdg_ring_e                   rec_ring,
    input  logic      [REC_BEATS_W-1:0] rec_beats,
    input  logic                        rec_blocked,
    output logic                        rec_done,

    // Flow control
    input  logic                   stop,
    input  logic [BUF_COUNT_W-1:0] avail,
    input  logic                   outstanding_full,
    output logic                   assign_valid,
    output logic [            4:0] assign_len,

    // Resets of the issue state
    input logic abort,
    input logic rewind,
    output logic busy,
    output logic reserved,
    output logic [1:0][RING_OFFSET_W-1:0] issue,

    // Issued burst
    output logic                          aw_fire,
    output bdg_ring_e                     aw_ring,
    output logic                          aw_record_last,
    output logic      [RING_OFFSET_W-1:0] aw_record_end,
    output logic      [  REC_BEATS_W-1:0] aw_record_beats,

    // AW channel
    output logic [ADDR_W-1:0] awaddr,
    output logic [       7:0] awlen,
    output logic              awvalid,
    input  logic              awready
);

  localparam int OFFSET_W = RING_OFFSET_W;
  localparam int WIDE_W = OFFSET_W + 1;
  localparam int BEAT_SHIFT = 4;
  localparam int RING_BEATS_W = OFFSET_W - BEAT_SHIFT;
  localparam int PAGE_BEATS_W = 9;
  localparam logic [4:0] MAX_BURST = 5'd16;
  localparam logic [PAGE_BEATS_W-1:0] PAGE_BEATS = 9'd256;
  localparam logic [OFFSET_W-1:0] SLOT_BYTES = 32'd16;

  typedef enum logic [2:0] {
    I_IDLE,
    I_FIT0,
    I_FIT1,
    I_FIT2,
    I_LEN,
    I_AW
  } state_e;

  state_e state;

  logic [1:0][ADDR_W-1:0] base_q;
  logic [1:0][OFFSET_W-1:0] size_q;
  logic [1:0][OFFSET_W-1:0] size_slot_q;
  logic [1:0][OFFSET_W-1:0] tail_q;

  bdg_ring_e ring;
  logic [REC_BEATS_W-1:0] beats;
  logic [OFFSET_W-1:0] bytes;

  // Fit pipeline
  logic [WIDE_W-1:0] to_tail;
  logic tail_ahead;
  logic [OFFSET_W-1:0] ring_size;
  logic [OFFSET_W-1:0] ring_size_slot;
  logic [WIDE_W-1:0] end_raw;
  logic [RING_BEATS_W-1:0] to_ring_end;
  logic [ADDR_W-1:0] start_addr;
  logic [WIDE_W-1:0] free_space;
  logic [WIDE_W-1:0] end_wrapped;
  logic fits;
  logic [OFFSET_W-1:0] start_offset;
  logic [OFFSET_W-1:0] end_offset;
  logic [OFFSET_W-1:0] start_offset_q;
  logic [OFFSET_W-1:0] end_offset_q;

  // Burst cursor
  logic [ADDR_W-1:0] cursor;
  logic [RING_BEATS_W-1:0] ring_left;
  logic [REC_BEATS_W-1:0] record_left;
  logic [4:0] len;
  logic [4:0] record_clamp;
  logic [4:0] ring_clamp;
  logic [4:0] page_clamp;
  logic [PAGE_BEATS_W-1:0] page_left;
  logic [4:0] len_q;
  logic wrap_q;
  logic last_q;
  logic can_issue;
  logic commit;

  assign bytes = {{(OFFSET_W - REC_BEATS_W - BEAT_SHIFT) {1'b0}}, beats, 4'b0000};
  assign busy = (state != I_IDLE);
  assign reserved = (state == I_LEN) || (state == I_AW);

  // Settings, the tail a few clocks late
  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      base_q[r] <= {base[r][ADDR_W-1:BEAT_SHIFT], 4'b0000};
      size_q[r] <= size[r];
      size_slot_q[r] <= size_q[r] - SLOT_BYTES;
      tail_q[r] <= {tail[r][OFFSET_W-1:BEAT_SHIFT], 4'b0000};
    end
  end

  // Fit check
  always_ff @(posedge clk) begin
    to_tail <= {1'b0, tail_q[ring]} - {1'b0, issue[ring]};
    end_raw <= {1'b0, issue[ring]} + {1'b0, bytes};
    to_ring_end <= size_q[ring][OFFSET_W-1:BEAT_SHIFT] - issue[ring][OFFSET_W-1:BEAT_SHIFT];
    start_addr <= base_q[ring] + ADDR_W'(issue[ring]);
    start_offset <= issue[ring];
    tail_ahead <= tail_q[ring] > issue[ring];
    ring_size <= size_q[ring];
    ring_size_slot <= size_slot_q[ring];
    if (tail_ahead) begin
      free_space <= to_tail - {1'b0, SLOT_BYTES};
    end else begin
      free_space <= to_tail + {1'b0, ring_size_slot};
    end
    end_wrapped <= end_raw - {1'b0, ring_size};
  end

  assign fits = !free_space[OFFSET_W] && (free_space >= {1'b0, bytes});
  assign end_offset = end_wrapped[OFFSET_W] ? end_raw[OFFSET_W-1:0] : end_wrapped[OFFSET_W-1:0];
  assign commit = (state == I_FIT2) && fits && !stop && !rec_blocked && !abort && !rewind;

  // Burst length
  assign page_left = PAGE_BEATS - {1'b0, cursor[11:BEAT_SHIFT]};
  assign record_clamp = (record_left >= REC_BEATS_W'(MAX_BURST)) ? MAX_BURST : record_left[4:0];
  assign ring_clamp = (ring_left >= RING_BEATS_W'(MAX_BURST)) ? MAX_BURST : ring_left[4:0];
  assign page_clamp = (page_left >= PAGE_BEATS_W'(MAX_BURST)) ? MAX_BURST : page_left[4:0];

  always_comb begin
    len = record_clamp;
    if (ring_clamp < len) begin
      len = ring_clamp;
    end
    if (page_clamp < len) begin
      len = page_clamp;
    end
  end

  assign can_issue = !awvalid && (state == I_AW) && !stop && !rec_blocked && !outstanding_full
      && (avail >= BUF_COUNT_W'(len_q));
  assign assign_valid = can_issue;
  assign assign_len = len_q;
  assign aw_fire = awvalid && awready;
  assign aw_ring = ring;
  assign aw_record_last = last_q;
  assign aw_record_end = end_offset_q;
  assign aw_record_beats = beats;
  assign rec_done = aw_fire && last_q;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= I_IDLE;
      awvalid <= 1'b0;
      issue   <= '0;
    end else if (rewind) begin
      state <= I_IDLE;
      issue <= head;
    end else if (abort) begin
      state <= I_IDLE;
      if (reserved) begin
        issue[ring] <= start_offset_q;
      end
    end else begin
      case (state)
        I_IDLE: begin
          if (rec_pending && !rec_blocked && !stop) begin
            state <= I_FIT0;
          end
        end
        I_FIT0:  state <= I_FIT1;
        I_FIT1:  state <= I_FIT2;
        I_FIT2: begin
          if (stop || rec_blocked) begin
            state <= I_IDLE;
          end else if (commit) begin
            state <= I_LEN;
            issue[ring] <= end_offset;
          end else begin
            state <= I_FIT0;
          end
        end
        I_LEN:   state <= I_AW;
        I_AW: begin
          if (can_issue) begin
            awvalid <= 1'b1;
          end
          if (aw_fire) begin
            awvalid <= 1'b0;
            state   <= last_q ? I_IDLE : I_LEN;
          end
        end
        default: state <= I_IDLE;
      endcase
    end
  end

  // Record and cursor
  always_ff @(posedge clk) begin
    if (state == I_IDLE) begin
      ring  <= rec_ring;
      beats <= rec_beats;
    end
    if (commit) begin
      start_offset_q <= start_offset;
      end_offset_q <= end_offset;
      cursor <= start_addr;
      ring_left <= to_ring_end;
      record_left <= beats;
    end else if (state == I_LEN) begin
      len_q  <= len;
      wrap_q <= ({{(RING_BEATS_W - 5) {1'b0}}, len} == ring_left);
      last_q <= ({{(REC_BEATS_W - 5) {1'b0}}, len} == record_left);
    end else if (aw_fire) begin
      record_left <= record_left - REC_BEATS_W'(len_q);
      if (wrap_q) begin
        cursor <= base_q[ring];
        ring_left <= size_q[ring][OFFSET_W-1:BEAT_SHIFT];
      end else begin
        cursor <= cursor + {{(ADDR_W - 5 - BEAT_SHIFT) {1'b0}}, len_q, 4'b0000};
        ring_left <= ring_left - RING_BEATS_W'(len_q);
      end
    end
    if (can_issue) begin
      awaddr <= cursor;
      awlen  <= {3'b000, len_q - 1'b1};
    end
  end

endmodule
