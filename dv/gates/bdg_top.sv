// Stand-in for the top that runs the synthesized netlist (bdg_top_gates)
// under the testbench. The netlist has its sizes built in, so a testbench
// that asks for other sizes stops at time 0.
`ifndef BDG_GATES_RING_SAMPLES
`define BDG_GATES_RING_SAMPLES 131072
`endif
`ifndef BDG_GATES_LINE_SAMPLES
`define BDG_GATES_LINE_SAMPLES 16384
`endif
`ifndef BDG_GATES_MAX_FFT
`define BDG_GATES_MAX_FFT 1024
`endif
`ifndef BDG_GATES_MAX_Z
`define BDG_GATES_MAX_Z 1024
`endif
`ifndef BDG_GATES_CODE_TABLE_DEPTH
`define BDG_GATES_CODE_TABLE_DEPTH 2048
`endif

module bdg_top
  import bdg_pkg::*;
#(
    parameter int RING_SAMPLES = `BDG_GATES_RING_SAMPLES,
    parameter int LINE_SAMPLES = `BDG_GATES_LINE_SAMPLES,
    parameter int MAX_FFT = `BDG_GATES_MAX_FFT,
    parameter int MAX_Z = `BDG_GATES_MAX_Z,
    parameter int MAX_ROWS = 24,
    parameter int MAX_COLS = 48,
    parameter int CODE_TABLE_DEPTH = `BDG_GATES_CODE_TABLE_DEPTH,
    parameter int AXI_ADDR_WIDTH = 40
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      s_axis_iq_tvalid,
    output logic                      s_axis_iq_tready,
    input  logic [              31:0] s_axis_iq_tdata,
    input  logic                      s_axis_iq_tuser,
    input  logic                      s_axis_iq_b_tvalid,
    output logic                      s_axis_iq_b_tready,
    input  logic [              31:0] s_axis_iq_b_tdata,
    input  logic                      s_axis_iq_b_tuser,
    input  logic                      pps,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [   AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [               2:0] s_axil_awprot,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [   AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic [   AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [               2:0] s_axil_arprot,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [   AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,
    output logic [      AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic [               3:0] m_axi_awqos,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [    AXI_DATA_W-1:0] m_axi_wdata,
    output logic [    AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    input  logic [      AXI_ID_W-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    output logic                      irq
);

  initial begin
    if (RING_SAMPLES != `BDG_GATES_RING_SAMPLES || LINE_SAMPLES != `BDG_GATES_LINE_SAMPLES ||
        MAX_FFT != `BDG_GATES_MAX_FFT ||
        MAX_Z != `BDG_GATES_MAX_Z || MAX_ROWS != 24 || MAX_COLS != 48 ||
        CODE_TABLE_DEPTH != `BDG_GATES_CODE_TABLE_DEPTH || AXI_ADDR_WIDTH != 40) begin
      $fatal(
          1,
          "netlist built with RING_SAMPLES=%0d LINE_SAMPLES=%0d MAX_FFT=%0d MAX_Z=%0d CODE_TABLE_DEPTH=%0d",
          `BDG_GATES_RING_SAMPLES, `BDG_GATES_LINE_SAMPLES, `BDG_GATES_MAX_FFT, `BDG_GATES_MAX_Z,
          `BDG_GATES_CODE_TABLE_DEPTH);
    end
  end

  bdg_top_gates u_gates (.*);

endmodule
