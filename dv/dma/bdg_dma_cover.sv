// Cover points of the test plan seen at the DMA unit's ports

covergroup bdg_dma_cg with function sample (
    int response,
    int outstanding,
    bit frame_wrap,
    bit status_wrap,
    bit frame_full,
    bit status_full,
    bit rst_first,
    bit rx_first,
    bit dma_first
);
  write_response: coverpoint response {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
  bursts_outstanding: coverpoint outstanding {bins eight = {8};}
  frame_ring_wrap: coverpoint frame_wrap {bins yes = {1};}
  status_ring_wrap: coverpoint status_wrap {bins yes = {1};}
  frame_tail_full: coverpoint frame_full {bins yes = {1};}
  status_tail_full: coverpoint status_full {bins yes = {1};}
  rst_n_first_clock_record: coverpoint rst_first {bins yes = {1};}
  rx_reset_first_clock_record: coverpoint rx_first {bins yes = {1};}
  dma_reset_first_clock_record: coverpoint dma_first {bins yes = {1};}
endgroup

module bdg_dma_cover
  import bdg_pkg::*;
#(
    parameter int ADDR_W = 40
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           rx_rst_n,
    input logic                                           rec_valid,
    input logic                                           rec_ready,
    input logic                                           rec_first,
    input bdg_ring_e                                      rec_ring,
    input logic      [REC_BEATS_W-1:0]                    rec_beats,
    input logic                                           awvalid,
    input logic                                           awready,
    input logic      [     ADDR_W-1:0]                    awaddr,
    input logic                                           wvalid,
    input logic      [            1:0]                    bresp,
    input logic                                           bvalid,
    input logic                                           bready,
    input logic      [            1:0][       ADDR_W-1:0] base,
    input logic      [            1:0][RING_OFFSET_W-1:0] size,
    input logic      [            1:0][RING_OFFSET_W-1:0] tail,
    input logic      [            1:0][RING_OFFSET_W-1:0] head,
    input logic                                           reset_req,
    input logic                                           reset_done,
    input logic                                           halted
);

  // A record waits on the tail when it has waited this many clocks with
  // nothing outstanding, so that the issue pointer equals the head
  localparam int FullClocks = 4;

  bdg_dma_cg dma_cov = new();

  int outstanding;
  logic rst_n_last;
  logic rx_rst_n_last;
  logic reset_done_last;
  logic [1:0][RING_OFFSET_W-1:0] last_offset;
  logic [1:0] offset_seen;
  int wait_clocks[2];

  always_ff @(posedge clk) begin
    int response;
    int count;
    logic [1:0] wrap;
    logic [1:0] full;
    logic [RING_OFFSET_W-1:0] offset;
    logic [RING_OFFSET_W-1:0] free;
    logic rst_first;
    logic rx_first;
    logic dma_first;

    response = (bvalid && bready) ? int'(bresp) : -1;
    count = outstanding + int'(awvalid && awready) - int'(bvalid && bready);
    wrap = '0;
    full = '0;
    for (int ring = 0; ring < 2; ring++) begin
      offset = RING_OFFSET_W'(awaddr - base[ring]);
      if (awvalid && awready && awaddr >= base[ring] && offset < size[ring]) begin
        wrap[ring] = offset_seen[ring] && offset < last_offset[ring];
        last_offset[ring] <= offset;
        offset_seen[ring] <= 1'b1;
      end
      free = (size[ring] < 32) ? '1 : (tail[ring] + 2 * size[ring] - head[ring] - 16) % size[ring];
      full[ring] = wait_clocks[ring] >= FullClocks;
      if (rst_n && rec_valid && rec_first && !rec_ready && int'(rec_ring) == ring &&
          outstanding == 0 && !awvalid && !wvalid && !halted && !reset_req &&
          32'(rec_beats) * 16 > free)
        wait_clocks[ring] <= wait_clocks[ring] + 1;
      else wait_clocks[ring] <= 0;
    end
    rst_first = rst_n && !rst_n_last && rec_valid;
    rx_first  = rst_n && rst_n_last && rx_rst_n && !rx_rst_n_last && rec_valid;
    dma_first = rst_n && reset_done_last && rec_valid;

    if (response >= 0 || (awvalid && awready) || wrap != 0 || full != 0 || rst_first || rx_first ||
        dma_first)
      dma_cov.sample(response, (awvalid && awready) ? count : 0, wrap[RING_FRAME],
                     wrap[RING_STATUS], full[RING_FRAME], full[RING_STATUS], rst_first, rx_first,
                     dma_first);

    rst_n_last <= rst_n;
    rx_rst_n_last <= rx_rst_n;
    reset_done_last <= reset_done;
    if (!rst_n) begin
      outstanding <= 0;
      offset_seen <= '0;
    end else begin
      outstanding <= count;
    end
  end

endmodule

bind bdg_dma_tb bdg_dma_cover #(
    .ADDR_W(ADDR_W)
) cover_ports (
    .clk       (clk),
    .rst_n     (rst_n),
    .rx_rst_n  (rx_rst_n),
    .rec_valid (rec.valid),
    .rec_ready (rec.ready),
    .rec_first (rec.first),
    .rec_ring  (rec.ring),
    .rec_beats (rec.beats),
    .awvalid   (axi.awvalid),
    .awready   (axi.awready),
    .awaddr    (axi.awaddr),
    .wvalid    (axi.wvalid),
    .bresp     (axi.bresp),
    .bvalid    (axi.bvalid),
    .bready    (axi.bready),
    .base      (ctl.base),
    .size      (ctl.size),
    .tail      (ctl.tail),
    .head      (ctl.head),
    .reset_req (ctl.reset_req),
    .reset_done(ctl.reset_done),
    .halted    (ctl.halted)
);
