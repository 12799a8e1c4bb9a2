module bdg_dma
  import bdg_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 40
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      rx_rst_n,
    bdg_rec_if.dst                    rec,
    bdg_dma_ctl_if.dma                ctl,
    output logic [AXI_ID_W-1:0]       m_axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic [7:0]                m_axi_awlen,
    output logic [2:0]                m_axi_awsize,
    output logic [1:0]                m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [3:0]                m_axi_awcache,
    output logic [2:0]                m_axi_awprot,
    output logic [3:0]                m_axi_awqos,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [AXI_DATA_W-1:0]     m_axi_wdata,
    output logic [AXI_STRB_W-1:0]     m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    input  logic [AXI_ID_W-1:0]       m_axi_bid,
    input  logic [1:0]                m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready
);
  // Placeholder until the unit lands
  assign rec.ready = 1'b0;
  assign ctl.head = '0;
  assign ctl.reset_done = 1'b0;
  assign ctl.halted = 1'b0;
  assign ctl.err_valid = 1'b0;
  assign ctl.err_ring = RING_FRAME;
  assign ctl.err_resp = '0;
  assign ctl.err_addr = '0;
  assign ctl.rec_written = '0;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b0;
endmodule
