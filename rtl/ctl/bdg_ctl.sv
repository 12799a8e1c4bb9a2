module bdg_ctl
  import bdg_pkg::*;
#(
    parameter int AXI_ADDR_WIDTH = 40,
    parameter int CODE_TABLE_DEPTH = 2048
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [2:0]             s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [3:0]             s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [1:0]             s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [2:0]             s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0]             s_axil_rresp,
    input  logic                   pps,
    output logic                   irq,
    output logic                   rx_rst_n,
    bdg_fe_ctl_if.ctl              fe_ctl,
    bdg_desc_if.src                win_desc,
    bdg_cfg_if.ctl                 cfg,
    bdg_mem_if.slave               modcod_rd,
    bdg_mem_if.master              code_wr,
    bdg_dma_ctl_if.ctl             dma_ctl,
    bdg_evt_if.ctl                 evt
);
  // Placeholder until the unit lands
  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_bresp = '0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rvalid = 1'b0;
  assign s_axil_rdata = '0;
  assign s_axil_rresp = '0;
  assign irq = 1'b0;
  assign rx_rst_n = rst_n;
  assign fe_ctl.start = 1'b0;
  assign fe_ctl.prof = '0;
  assign fe_ctl.doppler = '0;
  assign fe_ctl.doppler_rate = '0;
  assign fe_ctl.open = 1'b0;
  assign fe_ctl.open_id = '0;
  assign fe_ctl.close = 1'b0;
  assign fe_ctl.close_cut = 1'b0;
  assign win_desc.valid = 1'b0;
  assign win_desc.desc = '0;
  assign cfg.cfg = '0;
  assign modcod_rd.req_ready = 1'b0;
  assign modcod_rd.rsp_valid = 1'b0;
  assign modcod_rd.rsp_rdata = '0;
  assign code_wr.req_valid = 1'b0;
  assign code_wr.req_write = 1'b0;
  assign code_wr.req_addr = '0;
  assign code_wr.req_wdata = '0;
  assign dma_ctl.enable = 1'b0;
  assign dma_ctl.base = '0;
  assign dma_ctl.size = '0;
  assign dma_ctl.tail = '0;
  assign dma_ctl.reset_req = 1'b0;
endmodule
