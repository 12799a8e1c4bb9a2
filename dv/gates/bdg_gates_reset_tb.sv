// Reset from X on the netlist: every control output of the top must be 0 or 1
// in the first clock after rst_n rises and in the clocks that follow
module bdg_gates_reset_tb;
  import bdg_pkg::*;

  localparam int AddrWidth = 40;

  logic clk;
  logic rst_n;
  int reset_clocks;
  int check_clocks;
  int errors;

  logic s_axis_iq_tready;
  logic s_axis_iq_b_tready;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AddrWidth-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic irq;

  logic [10:0] control;
  string control_names[11] = '{
      "s_axis_iq_tready",
      "s_axis_iq_b_tready",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "irq"
  };

  assign control = {
    s_axis_iq_tready,
    s_axis_iq_b_tready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Every input idle and known
  bdg_top #(
      .AXI_ADDR_WIDTH(AddrWidth)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_iq_tvalid  (1'b0),
      .s_axis_iq_tready  (s_axis_iq_tready),
      .s_axis_iq_tdata   ('0),
      .s_axis_iq_tuser   (1'b0),
      .s_axis_iq_b_tvalid(1'b0),
      .s_axis_iq_b_tready(s_axis_iq_b_tready),
      .s_axis_iq_b_tdata ('0),
      .s_axis_iq_b_tuser (1'b0),
      .pps               (1'b0),
      .s_axil_awvalid    (1'b0),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     ('0),
      .s_axil_awprot     ('0),
      .s_axil_wvalid     (1'b0),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      ('0),
      .s_axil_wstrb      ('0),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (1'b0),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (1'b0),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     ('0),
      .s_axil_arprot     ('0),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (1'b0),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (1'b0),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (1'b0),
      .m_axi_bid         ('0),
      .m_axi_bresp       ('0),
      .m_axi_bvalid      (1'b0),
      .m_axi_bready      (m_axi_bready),
      .irq               (irq)
  );

  task automatic check_known(int clock);
    for (int index = 0; index < 11; index++) begin
      if (control[10-index] !== 1'b0 && control[10-index] !== 1'b1) begin
        $error("%s is %b in clock %0d after reset", control_names[index], control[10-index], clock);
        errors++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 1;
    if (!$value$plusargs("check_clocks=%d", check_clocks)) check_clocks = 64;
    errors = 0;

    // rst_n low for exactly reset_clocks rising edges, from an unknown start.
    // With +reset_clocks=0 there is no reset at all, which must fail.
    rst_n  = reset_clocks == 0;
    repeat (reset_clocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int clock = 0; clock < check_clocks; clock++) begin
      check_known(clock);
      @(negedge clk);
    end

    if (errors != 0) begin
      $fatal(1, "reset check: %0d unknown control outputs after %0d reset clocks", errors,
             reset_clocks);
    end
    $display("10 control outputs known for %0d clocks after %0d reset clocks", check_clocks,
             reset_clocks);
    $display("TEST PASSED checks=%0d", 10 * check_clocks);
    $finish;
  end

endmodule
