// DMA responses. One queue entry per issued burst, popped by its B response
// (one ID, so responses come back in issue order). The last burst of a
// record moves that ring's head and frees the record, unless an error has
// been seen since the last DMA reset, in which case nothing moves until the
// DMA reset rewinds.
module bdg_dma_resp
  import bdg_pkg::*;
#(
    parameter int ADDR_W = 40,
    parameter int MAX_OUTSTANDING = 8
) (
    input logic clk,
    input logic rst_n,

    // Issued burst
    input logic                          aw_fire,
    input bdg_ring_e                     aw_ring,
    input logic                          aw_record_last,
    input logic      [RING_OFFSET_W-1:0] aw_record_end,
    input logic      [  REC_BEATS_W-1:0] aw_record_beats,
    input logic      [       ADDR_W-1:0] aw_addr,

    // B channel
    input  logic [1:0] bresp,
    input  logic       bvalid,
    output logic       bready,

    // State
    input  logic                                           clear_error,
    output logic                                           outstanding_full,
    output logic                                           outstanding_none,
    output logic                                           release_valid,
    output logic      [REC_BEATS_W-1:0]                    release_beats,
    output logic      [            1:0][RING_OFFSET_W-1:0] head,
    output logic      [            1:0]                    head_moved,
    output logic                                           error_seen,
    output bdg_ring_e                                      error_ring,
    output logic      [            1:0]                    error_resp,
    output logic      [     ADDR_W-1:0]                    error_addr
);

  typedef struct packed {
    bdg_ring_e                ring;
    logic                     record_last;
    logic [RING_OFFSET_W-1:0] record_end;
    logic [REC_BEATS_W-1:0]   record_beats;
    logic [ADDR_W-1:0]        addr;
  } burst_t;

  localparam int QUEUE_W = $bits(burst_t);

  burst_t push_entry;
  burst_t front;
  logic b_fire;
  logic b_error;
  logic queue_empty;
  logic [$clog2(MAX_OUTSTANDING):0] queue_count;

  localparam logic [$clog2(
MAX_OUTSTANDING
):0] QUEUE_FULL = ($clog2(
      MAX_OUTSTANDING
  ) + 1)'(MAX_OUTSTANDING);

  assign push_entry = '{
          ring: aw_ring,
          record_last: aw_record_last,
          record_end: aw_record_end,
          record_beats: aw_record_beats,
          addr: aw_addr
      };

  bdg_dma_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire),
      .push_data(push_entry),
      .pop      (b_fire),
      .pop_data (front),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign outstanding_none = queue_empty;
  assign outstanding_full = (queue_count == QUEUE_FULL);
  assign b_fire = bvalid && bready && !queue_empty;
  assign b_error = bresp[1];

  // Responses are taken from the first clock out of reset
  assign bready = rst_n;

  assign release_valid = b_fire && !b_error && !error_seen && front.record_last;
  assign release_beats = front.record_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      head_moved <= '0;
      error_seen <= 1'b0;
      error_ring <= RING_FRAME;
      error_resp <= AXI_RESP_OKAY;
      error_addr <= '0;
    end else begin
      head_moved <= '0;
      if (release_valid) begin
        head[front.ring] <= front.record_end;
        head_moved[front.ring] <= 1'b1;
      end
      if (clear_error) begin
        error_seen <= 1'b0;
      end else if (b_fire && b_error && !error_seen) begin
        error_seen <= 1'b1;
        error_ring <= front.ring;
        error_resp <= bresp;
        error_addr <= front.addr;
      end
    end
  end

endmodule
