// AXI4-Lite slave for the control registers. Write address and write data are
// caught in their own holding registers in either order; when both are held
// and no write response is pending, the write is presented to the register
// file until it reports done, and the response follows at the next edge.
// Reads work the same way with one address register.
module bdg_ctl_axil
  import bdg_pkg::*;
  import bdg_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [     STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [ AXI_RESP_W-1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [ AXI_RESP_W-1:0] s_axil_rresp,

    // Register file side
    output logic                   wr_req,
    output logic [AXIL_ADDR_W-1:0] wr_addr,
    output logic [     WORD_W-1:0] wr_data,
    output logic [     STRB_W-1:0] wr_strb,
    input  logic                   wr_done,
    input  logic                   wr_err,
    output logic                   rd_req,
    output logic [AXIL_ADDR_W-1:0] rd_addr,
    input  logic                   rd_done,
    input  logic [     WORD_W-1:0] rd_data,
    input  logic                   rd_err
);

  logic                   aw_full;
  logic [AXIL_ADDR_W-1:0] aw_addr;
  logic                   w_full;
  logic [     WORD_W-1:0] w_data;
  logic [     STRB_W-1:0] w_strb;
  logic                   b_valid;
  logic                   b_err;
  logic                   ar_full;
  logic [AXIL_ADDR_W-1:0] ar_addr;
  logic                   r_valid;
  logic                   r_err;
  logic [     WORD_W-1:0] r_data;

  logic                   aw_take;
  logic                   w_take;
  logic                   b_take;
  logic                   ar_take;
  logic                   r_take;

  // Handshakes
  assign s_axil_awready = rst_n && !aw_full;
  assign s_axil_wready = rst_n && !w_full;
  assign s_axil_arready = rst_n && !ar_full;
  assign s_axil_bvalid = rst_n && b_valid;
  assign s_axil_rvalid = rst_n && r_valid;
  assign s_axil_bresp = b_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axil_rresp = r_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_axil_rdata = r_data;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign b_take = s_axil_bvalid && s_axil_bready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign r_take = s_axil_rvalid && s_axil_rready;

  // Requests to the register file
  assign wr_req = aw_full && w_full && !b_valid;
  assign wr_addr = aw_addr;
  assign wr_data = w_data;
  assign wr_strb = w_strb;
  assign rd_req = ar_full && !r_valid;
  assign rd_addr = ar_addr;

  // Write channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      b_valid <= 1'b0;
      b_err   <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full <= 1'b1;
      end else if (wr_req && wr_done) begin
        aw_full <= 1'b0;
      end

      if (w_take) begin
        w_full <= 1'b1;
      end else if (wr_req && wr_done) begin
        w_full <= 1'b0;
      end

      if (wr_req && wr_done) begin
        b_valid <= 1'b1;
        b_err   <= wr_err;
      end else if (b_take) begin
        b_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Read channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
      r_valid <= 1'b0;
      r_err   <= 1'b0;
      r_data  <= '0;
    end else begin
      if (ar_take) begin
        ar_full <= 1'b1;
      end else if (rd_req && rd_done) begin
        ar_full <= 1'b0;
      end

      if (rd_req && rd_done) begin
        r_valid <= 1'b1;
        r_err   <= rd_err;
        r_data  <= rd_err ? '0 : rd_data;
      end else if (r_take) begin
        r_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_addr <= s_axil_araddr;
    end
  end

endmodule
