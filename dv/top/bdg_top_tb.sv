// Top-level testbench: the block with its DDC, register, host memory and PPS models
`ifndef BDG_TB_RING_SAMPLES
`define BDG_TB_RING_SAMPLES 131072
`endif

module bdg_top_tb;
  import bdg_pkg::*;
  import bdg_tb_pkg::*;
  import bdg_top_pkg::*;

  localparam int AddrWidth = 40;

  logic clk;
  logic rst_n;
  longint unsigned watchdog_cycles;
  string test_name;
  int seed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  bdg_tb_axil_if axil (.clk(clk));
  bdg_tb_axi_if #(.ADDR_W(AddrWidth)) axi (.clk(clk));
  bdg_tb_iq_if iq (.clk(clk));

  assign rst_n = iq.rst_n;

  // Time counter as the specification defines it: 0 in the first clock with rst_n high
  always_ff @(posedge clk) begin
    if (!rst_n) iq.time_now <= '0;
    else iq.time_now <= iq.time_now + 64'd1;
  end

  bdg_top #(
      .AXI_ADDR_WIDTH(AddrWidth),
      .RING_SAMPLES  (`BDG_TB_RING_SAMPLES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_iq_tvalid(iq.tvalid),
      .s_axis_iq_tready(iq.tready),
      .s_axis_iq_tdata (iq.tdata),
      .pps             (iq.pps),
      .s_axil_awvalid  (axil.awvalid),
      .s_axil_awready  (axil.awready),
      .s_axil_awaddr   (axil.awaddr),
      .s_axil_awprot   (axil.awprot),
      .s_axil_wvalid   (axil.wvalid),
      .s_axil_wready   (axil.wready),
      .s_axil_wdata    (axil.wdata),
      .s_axil_wstrb    (axil.wstrb),
      .s_axil_bvalid   (axil.bvalid),
      .s_axil_bready   (axil.bready),
      .s_axil_bresp    (axil.bresp),
      .s_axil_arvalid  (axil.arvalid),
      .s_axil_arready  (axil.arready),
      .s_axil_araddr   (axil.araddr),
      .s_axil_arprot   (axil.arprot),
      .s_axil_rvalid   (axil.rvalid),
      .s_axil_rready   (axil.rready),
      .s_axil_rdata    (axil.rdata),
      .s_axil_rresp    (axil.rresp),
      .m_axi_awid      (axi.awid),
      .m_axi_awaddr    (axi.awaddr),
      .m_axi_awlen     (axi.awlen),
      .m_axi_awsize    (axi.awsize),
      .m_axi_awburst   (axi.awburst),
      .m_axi_awlock    (axi.awlock),
      .m_axi_awcache   (axi.awcache),
      .m_axi_awprot    (axi.awprot),
      .m_axi_awqos     (axi.awqos),
      .m_axi_awvalid   (axi.awvalid),
      .m_axi_awready   (axi.awready),
      .m_axi_wdata     (axi.wdata),
      .m_axi_wstrb     (axi.wstrb),
      .m_axi_wlast     (axi.wlast),
      .m_axi_wvalid    (axi.wvalid),
      .m_axi_wready    (axi.wready),
      .m_axi_bid       (axi.bid),
      .m_axi_bresp     (axi.bresp),
      .m_axi_bvalid    (axi.bvalid),
      .m_axi_bready    (axi.bready),
      .irq             (iq.irq)
  );

  initial begin
    bdg_top_env env;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    iq.rst_n = 1'b0;
    iq.pps = 1'b0;
    env = new(axil, axi, iq, seed);

    // Cycle watchdog
    fork
      begin
        repeat (watchdog_cycles) @(posedge clk);
        $fatal(1, "watchdog: %0d cycles without the end of test %s", watchdog_cycles, test_name);
      end
    join_none

    env.run_test(test_name);
    $finish;
  end

endmodule
