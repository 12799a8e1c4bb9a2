// At most eight AXI bursts outstanding from the DMA. The slave here may
// answer a burst before its data, which covers every legal slave.
module dma_axi_fv
  import bdg_pkg::*;
#(
    parameter int ADDR_W = 16,
    parameter int MAX_REC_BEATS = 12,
    parameter int FRAME_BASE = 'h0FC0,
    parameter int FRAME_BYTES = 256,
    parameter int STATUS_BASE = 'h2000,
    parameter int STATUS_BYTES = 128,
    // A run from reset with a slave that never answers and a source that
    // offers one-beat frame records back to back
    parameter bit SILENT = 1'b0
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           rx_rst_n,
    input logic                                           src_offer,
    input bdg_ring_e                                      src_ring,
    input logic      [REC_BEATS_W-1:0]                    src_beats,
    input logic                                           enable,
    input logic      [            1:0][              3:0] base_low,
    input logic      [            1:0][RING_OFFSET_W-1:0] tail,
    input logic                                           reset_req,
    input logic                                           awready,
    input logic                                           wready,
    input logic                                           bvalid,
    input logic      [            1:0]                    bresp
);

  localparam int OFFSET_W = RING_OFFSET_W;
  localparam logic [OFFSET_W-1:0] SLOT_BYTES = OFFSET_W'(16);

  logic started;
  logic [1:0][ADDR_W-1:0] ring_base;
  logic [1:0][OFFSET_W-1:0] size;
  logic [1:0][OFFSET_W-1:0] tail_offset;
  logic [1:0][OFFSET_W-1:0] head;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic wlast;
  logic wvalid;
  logic bready;

  dma_env_fv #(
      .ADDR_W       (ADDR_W),
      .MAX_REC_BEATS(MAX_REC_BEATS),
      .FRAME_BASE   (FRAME_BASE),
      .FRAME_BYTES  (FRAME_BYTES),
      .STATUS_BASE  (STATUS_BASE),
      .STATUS_BYTES (STATUS_BYTES),
      .B_AFTER_W    (1'b0),
      .QUIET        (SILENT)
  ) u_env (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_rst_n   (rx_rst_n),
      .src_offer  (src_offer),
      .src_ring   (src_ring),
      .src_beats  (src_beats),
      .enable     (enable),
      .base_low   (base_low),
      .tail       (tail),
      .reset_req  (reset_req),
      .awready    (awready),
      .wready     (wready),
      .bvalid     (bvalid),
      .bresp      (bresp),
      .started    (started),
      .ring_base  (ring_base),
      .size       (size),
      .tail_offset(tail_offset),
      .head       (head),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awvalid    (awvalid),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .bready     (bready)
  );

  // Bursts issued and not yet answered
  localparam int MAX_OUTSTANDING = 8;

  logic aw_take;
  logic b_take;
  logic [4:0] outstanding;
  logic [3:0] queue_count;

  assign aw_take = awvalid && awready;
  assign b_take = bvalid && bready;
  assign queue_count = u_env.u_dma.u_resp.u_queue.count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 5'(aw_take) - 5'(b_take);
    end
  end

  // Silent run
  always_comb begin
    if (SILENT) begin
      assume (awready && wready && !bvalid);
      assume (src_offer && src_ring == RING_FRAME && src_beats == REC_BEATS_W'(1));
      assume (base_low == '0 && tail == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (outstanding <= 5'(MAX_OUTSTANDING));
      if (awvalid) begin
        assert (outstanding < 5'(MAX_OUTSTANDING));
      end

      // The write data path is moved only while it is idle
      if (u_env.u_dma.wdata_load) begin
        assert (u_env.u_dma.wdata_idle);
      end

      // Helpers for the induction
      assert ({1'b0, queue_count} == outstanding);
      assert ({1'b0, u_env.bursts_issued} == outstanding);
      if (u_env.u_dma.u_issue.awvalid) begin
        assert (u_env.u_dma.u_issue.state == 3'd5);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (outstanding == 5'd3 && awvalid);
    end
  end

endmodule
