// Formal environment of the DMA: record source, host software and AXI slave
module dma_env_fv
  import bdg_pkg::*;
#(
    parameter int ADDR_W = 16,
    parameter int MAX_REC_BEATS = 3,
    parameter int FRAME_BASE = 'h0FE0,
    parameter int FRAME_BYTES = 64,
    parameter int STATUS_BASE = 'h2000,
    parameter int STATUS_BYTES = 48,
    parameter bit B_AFTER_W = 1'b1,
    parameter bit QUIET = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic rx_rst_n,

    // Record source choices
    input logic                        src_offer,
    input bdg_ring_e                   src_ring,
    input logic      [REC_BEATS_W-1:0] src_beats,

    // Ring settings and software
    input logic                          enable,
    input logic [1:0][              3:0] base_low,
    input logic [1:0][RING_OFFSET_W-1:0] tail,
    input logic                          reset_req,

    // AXI slave choices
    input logic       awready,
    input logic       wready,
    input logic       bvalid,
    input logic [1:0] bresp,

    // Seen at the ports
    output logic                                 started,
    output logic [       1:0][       ADDR_W-1:0] ring_base,
    output logic [       1:0][RING_OFFSET_W-1:0] size,
    output logic [       1:0][RING_OFFSET_W-1:0] tail_offset,
    output logic [       1:0][RING_OFFSET_W-1:0] head,
    output logic [ADDR_W-1:0]                    awaddr,
    output logic [       7:0]                    awlen,
    output logic                                 awvalid,
    output logic                                 wlast,
    output logic                                 wvalid,
    output logic                                 bready
);

  localparam int OFFSET_W = RING_OFFSET_W;

  bdg_rec_if rec ();
  bdg_dma_ctl_if #(.ADDR_W(ADDR_W)) ctl ();

  logic [AXI_ID_W-1:0] awid;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;

  bdg_dma #(
      .AXI_ADDR_WIDTH(ADDR_W)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_rst_n     (rx_rst_n),
      .rec          (rec),
      .ctl          (ctl),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awqos  (awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    ('0),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready)
  );

  // First clock is in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign started = started_q;

  // Previous-clock copies for the assumptions
  logic rst_n_q;
  logic rx_rst_n_q;
  logic rec_valid_q;
  logic rec_ready_q;
  bdg_ring_e src_ring_q;
  logic [REC_BEATS_W-1:0] src_beats_q;
  logic [1:0][OFFSET_W-1:0] tail_q;
  logic [1:0][OFFSET_W-1:0] head_q;
  logic bvalid_q;
  logic bready_q;
  logic [1:0] bresp_q;

  always_ff @(posedge clk) begin
    bvalid_q <= bvalid;
    bready_q <= bready;
    bresp_q <= bresp;
    rst_n_q <= rst_n;
    rx_rst_n_q <= rx_rst_n;
    rec_valid_q <= rec.valid;
    rec_ready_q <= rec.ready;
    src_ring_q <= src_ring;
    src_beats_q <= src_beats;
    tail_q <= tail_offset;
    head_q <= head;
  end

  function automatic logic [OFFSET_W:0] ring_dist(input logic [OFFSET_W-1:0] from,
                                                  input logic [OFFSET_W-1:0] to,
                                                  input logic [OFFSET_W-1:0] ring_size);
    if (to >= from) begin
      return {1'b0, to} - {1'b0, from};
    end
    return {1'b0, to} + {1'b0, ring_size} - {1'b0, from};
  endfunction

  // Record source: whole records of 1 to MAX_REC_BEATS beats, held until
  // taken, cut short by the receive reset
  logic in_record;
  bdg_ring_e record_ring;
  logic [REC_BEATS_W-1:0] record_beats;
  logic [REC_BEATS_W-1:0] record_taken;

  assign rec.valid = rst_n && rx_rst_n && src_offer;
  assign rec.data = '0;
  assign rec.first = !in_record;
  assign rec.ring = in_record ? record_ring : src_ring;
  assign rec.beats = in_record ? record_beats : src_beats;
  assign rec.last  = in_record ? (record_taken == record_beats - 1'b1)
                              : (src_beats == REC_BEATS_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_rst_n) begin
      in_record <= 1'b0;
      record_taken <= '0;
    end else if (rec.valid && rec.ready) begin
      in_record <= !rec.last;
      record_taken <= rec.first ? REC_BEATS_W'(1) : record_taken + 1'b1;
      if (rec.first) begin
        record_ring  <= src_ring;
        record_beats <= src_beats;
      end
    end
  end

  // AXI slave: a response only for a burst whose last beat has gone, or
  // with B_AFTER_W clear, for any burst whose AW has gone (a looser slave)
  logic [3:0] bursts_written;
  logic [3:0] bursts_issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_written <= '0;
      bursts_issued  <= '0;
    end else begin
      bursts_written <= bursts_written + 4'(wvalid && wready && wlast) - 4'(bvalid && bready);
      bursts_issued  <= bursts_issued + 4'(awvalid && awready) - 4'(bvalid && bready);
    end
  end

  // Ring settings, fixed; bits 3 to 0 of the base and tail are free because
  // the DMA must ignore them
  logic [1:0][ADDR_W-1:0] base;

  assign ring_base[RING_FRAME] = ADDR_W'(FRAME_BASE);
  assign ring_base[RING_STATUS] = ADDR_W'(STATUS_BASE);
  assign size[RING_FRAME] = OFFSET_W'(FRAME_BYTES);
  assign size[RING_STATUS] = OFFSET_W'(STATUS_BYTES);

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      base[r] = {ring_base[r][ADDR_W-1:4], base_low[r][3:0]};
      tail_offset[r] = {tail[r][OFFSET_W-1:4], 4'b0000};
    end
  end

  assign ctl.enable = enable;
  assign ctl.base = base;
  assign ctl.size = size;
  assign ctl.tail = tail;
  assign ctl.reset_req = reset_req;
  assign head = ctl.head;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end

    // Quiet runs: no resets, halts or bus errors
    if (QUIET) begin
      if (started) begin
        assume (rst_n && rx_rst_n);
      end
      assume (enable && !reset_req && bresp == 2'b00);
    end

    // Software: tail 0 around reset, then forward only and never past the head
    for (int r = 0; r < 2; r++) begin
      assume (tail_offset[r] < size[r]);
      if (!rst_n || !rst_n_q || !started) begin
        assume (tail_offset[r] == '0);
      end else begin
        assume (ring_dist(tail_q[r], tail_offset[r], size[r]) <=
                ring_dist(tail_q[r], head_q[r], size[r]));
      end
    end

    // Record source
    assume (src_beats >= REC_BEATS_W'(1));
    assume (src_beats <= REC_BEATS_W'(MAX_REC_BEATS));
    if (started && rst_n_q && rx_rst_n_q && rst_n && rx_rst_n && rec_valid_q && !rec_ready_q) begin
      assume (src_offer);
      if (!in_record) begin
        assume (src_ring == src_ring_q);
        assume (src_beats == src_beats_q);
      end
    end

    // AXI slave: a response is held until it is taken
    if (started && rst_n_q && rst_n && bvalid_q && !bready_q) begin
      assume (bvalid && bresp == bresp_q);
    end
    if (bvalid) begin
      if (B_AFTER_W) begin
        assume (bursts_written != '0);
      end else begin
        assume (bursts_issued != '0);
      end
    end
  end

endmodule
