// DMA write data. Burst lengths queue up in AW order, and the reader walks
// the retain buffer one beat per clock into a short output FIFO. A read is
// started only when the FIFO has room for it, counting the read in flight.
module bdg_dma_wdata
  import bdg_pkg::*;
#(
    parameter int BUF_BEATS = 768,
    parameter int MAX_OUTSTANDING = 8
) (
    input logic clk,
    input logic rst_n,

    // Issued burst
    input logic       aw_fire,
    input logic [4:0] aw_len,

    // Read pointer moves on a rewind or a drop
    input  logic                         load,
    input  logic [$clog2(BUF_BEATS)-1:0] load_ptr,
    output logic                         idle,

    // Retain buffer read port
    output logic                         buf_rd_en,
    output logic [$clog2(BUF_BEATS)-1:0] buf_rd_addr,
    input  logic [       AXI_DATA_W-1:0] buf_rd_data,

    // W channel
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready
);

  localparam int BUF_ADDR_W = $clog2(BUF_BEATS);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH) + 1;
  localparam logic [BUF_ADDR_W-1:0] BUF_LAST = BUF_ADDR_W'(BUF_BEATS - 1);
  localparam logic [OUT_COUNT_W-1:0] OUT_FULL = OUT_COUNT_W'(OUT_DEPTH);

  logic [4:0] queue_len;
  logic queue_empty;
  logic queue_pop;
  logic [4:0] burst_left;
  logic read;
  logic read_last;
  logic read_valid_q;
  logic read_last_q;
  logic out_empty;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_pop;
  logic [AXI_DATA_W:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue depth is watched by the bound checker only
  logic [$clog2(MAX_OUTSTANDING):0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bdg_dma_fifo #(
      .WIDTH(5),
      .DEPTH(MAX_OUTSTANDING)
  ) u_lengths (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire),
      .push_data(aw_len),
      .pop      (queue_pop),
      .pop_data (queue_len),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // Beat reader
  assign read = (out_count + OUT_COUNT_W'(read_valid_q) < OUT_FULL)
      && ((burst_left != '0) || !queue_empty);
  assign queue_pop = read && (burst_left == '0);
  assign read_last = (burst_left == '0) ? (queue_len == 5'd1) : (burst_left == 5'd1);
  assign buf_rd_en = read;
  assign idle = queue_empty && (burst_left == '0) && !read_valid_q && out_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_left   <= '0;
      buf_rd_addr  <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read;
      if (load) begin
        buf_rd_addr <= load_ptr;
      end else if (read) begin
        buf_rd_addr <= (buf_rd_addr == BUF_LAST) ? '0 : buf_rd_addr + 1'b1;
      end
      if (read) begin
        burst_left <= ((burst_left == '0) ? queue_len : burst_left) - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    read_last_q <= read_last;
  end

  bdg_dma_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_valid_q),
      .push_data({read_last_q, buf_rd_data}),
      .pop      (out_pop),
      .pop_data (out_data),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign wvalid  = !out_empty;
  assign wdata   = out_data[AXI_DATA_W-1:0];
  assign wlast   = out_data[AXI_DATA_W];
  assign wstrb   = '1;
  assign out_pop = wvalid && wready;

endmodule
