// DMA ring invariants also proved formally: the head stays between the tail
// and the issue pointer, and every burst lands past the unread bytes and
// short of the slot before the tail
module bdg_dma_fv_chk
  import bdg_pkg::*;
#(
    parameter int ADDR_W = 40
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0][       ADDR_W-1:0] base,
    input logic [1:0][RING_OFFSET_W-1:0] size,
    input logic [1:0][RING_OFFSET_W-1:0] tail,
    input logic [1:0][RING_OFFSET_W-1:0] issue,
    input logic [1:0][RING_OFFSET_W-1:0] head,

    input logic                   awvalid,
    input logic      [ADDR_W-1:0] awaddr,
    input logic      [       7:0] awlen,
    input bdg_ring_e              aw_ring,

    input logic wdata_load,
    input logic wdata_idle
);

  localparam int OFFSET_W = RING_OFFSET_W;
  localparam logic [OFFSET_W-1:0] SLOT_BYTES = 16;
  localparam logic [OFFSET_W:0] AW_BEAT_BYTES = 16;

  function automatic logic [OFFSET_W:0] ring_dist(input logic [OFFSET_W-1:0] from,
                                                  input logic [OFFSET_W-1:0] to,
                                                  input logic [OFFSET_W-1:0] ring_size);
    if (to >= from) begin
      return {1'b0, to} - {1'b0, from};
    end
    return {1'b0, to} + {1'b0, ring_size} - {1'b0, from};
  endfunction

  logic [1:0][OFFSET_W-1:0] tail_offset;
  logic [1:0] head_behind_issue;
  logic [OFFSET_W-1:0] aw_offset;
  logic [OFFSET_W:0] aw_bytes;
  logic [OFFSET_W:0] aw_from_tail;
  logic [OFFSET_W:0] unread;
  logic [OFFSET_W:0] aw_room;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      tail_offset[r] = {tail[r][OFFSET_W-1:4], 4'b0000};
      head_behind_issue[r] = ring_dist(tail_offset[r], head[r], size[r]) <=
          ring_dist(tail_offset[r], issue[r], size[r]);
    end
    aw_offset = OFFSET_W'(awaddr - {base[aw_ring][ADDR_W-1:4], 4'b0000});
    aw_bytes = (OFFSET_W + 1)'({awlen, 4'b0000}) + AW_BEAT_BYTES;
    aw_from_tail = ring_dist(tail_offset[aw_ring], aw_offset, size[aw_ring]);
    unread = ring_dist(tail_offset[aw_ring], head[aw_ring], size[aw_ring]);
    aw_room = {1'b0, size[aw_ring] - SLOT_BYTES};
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Only meaningful with both rings set up
  logic rings_set;

  assign rings_set = size[0] != '0 && size[1] != '0;

  head_between_tail_and_issue :
  assert property (rings_set |-> &head_behind_issue);
  burst_in_ring :
  assert property (rings_set && awvalid |-> {1'b0, aw_offset} + aw_bytes <= {1'b0, size[aw_ring]});
  burst_past_unread :
  assert property (rings_set && awvalid |-> aw_from_tail >= unread);
  burst_short_of_tail :
  assert property (rings_set && awvalid |-> aw_from_tail + aw_bytes <= aw_room);

  // The write data path is moved only while it is idle
  wdata_moved_idle :
  assert property (wdata_load |-> wdata_idle);

endmodule
