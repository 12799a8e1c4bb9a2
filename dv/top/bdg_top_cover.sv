// Cover points of the test plan seen at the top-level ports

covergroup bdg_top_reset_cg with function sample (
    bit rst_mid,
    bit rst_first_register,
    bit rst_first_sample,
    bit rx_mid,
    bit rx_first_sample,
    bit dma_mid
);
  rst_n_mid_traffic: coverpoint rst_mid {bins yes = {1};}
  rst_n_first_clock_register: coverpoint rst_first_register {bins yes = {1};}
  rst_n_first_clock_sample: coverpoint rst_first_sample {bins yes = {1};}
  rx_reset_mid_traffic: coverpoint rx_mid {bins yes = {1};}
  rx_reset_first_clock_sample: coverpoint rx_first_sample {bins yes = {1};}
  dma_reset_mid_traffic: coverpoint dma_mid {bins yes = {1};}
endgroup

covergroup bdg_top_input_cg with function sample (bit gap);
  valid_gap: coverpoint gap {bins yes = {1};}
endgroup

module bdg_top_cover
  import bdg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   axil_awvalid,
    input logic                   axil_awready,
    input logic [AXIL_ADDR_W-1:0] axil_awaddr,
    input logic                   axil_wvalid,
    input logic                   axil_wready,
    input logic [AXIL_DATA_W-1:0] axil_wdata,
    input logic                   axil_arvalid,
    input logic                   axi_awvalid,
    input logic                   axi_awready,
    input logic                   axi_wvalid,
    input logic                   axi_bvalid,
    input logic                   axi_bready,
    input logic                   iq_tvalid,
    input logic                   iq_tready
);

  // Mid-traffic means records in flight on the DMA port, or a sample taken
  // within the last RecentClocks clocks
  localparam int RecentClocks = 64;
  localparam int GapClocks = 16;
  localparam int CatchUpSamples = 4;
  localparam int CtrlDmaReset = 9;

  bdg_top_reset_cg reset_cov = new();
  bdg_top_input_cg input_cov = new();

  logic rst_n_last;
  logic tready_last;
  logic rx_reset_active;
  int outstanding;
  int since_sample;
  int idle_clocks;
  int run_clocks;
  logic sample_seen;
  logic after_gap;
  logic aw_held;
  logic w_held;
  logic [AXIL_ADDR_W-1:0] aw_addr_held;
  logic [AXIL_DATA_W-1:0] w_data_held;

  always_ff @(posedge clk) begin
    logic dma_busy;
    logic samples_recent;
    logic aw_now;
    logic w_now;
    logic [AXIL_ADDR_W-1:0] addr_now;
    logic [AXIL_DATA_W-1:0] data_now;
    logic rst_mid;
    logic rst_first_register;
    logic rst_first_sample;
    logic rx_mid;
    logic rx_first_sample;
    logic dma_mid;

    dma_busy = outstanding != 0 || axi_awvalid || axi_wvalid;
    samples_recent = sample_seen && since_sample < RecentClocks;
    rst_mid = rst_n_last && !rst_n && dma_busy && samples_recent;
    rst_first_register = rst_n && !rst_n_last && (axil_awvalid || axil_wvalid || axil_arvalid);
    rst_first_sample = rst_n && !rst_n_last && iq_tvalid;
    rx_mid = rst_n && rst_n_last && tready_last && !iq_tready && samples_recent;
    rx_first_sample = rst_n && rx_reset_active && !tready_last && iq_tready && iq_tvalid;

    // CTRL writes, address and data in either order
    aw_now = aw_held || (axil_awvalid && axil_awready);
    w_now = w_held || (axil_wvalid && axil_wready);
    addr_now = aw_held ? aw_addr_held : axil_awaddr;
    data_now = w_held ? w_data_held : axil_wdata;
    dma_mid = rst_n && aw_now && w_now && addr_now == AXIL_ADDR_W'(REG_CTRL) &&
        data_now[CtrlDmaReset] && dma_busy;

    if (rst_mid || rst_first_register || rst_first_sample || rx_mid || rx_first_sample || dma_mid)
      reset_cov.sample(rst_mid, rst_first_register, rst_first_sample, rx_mid, rx_first_sample,
                       dma_mid);

    // Input valid gap followed by samples in back-to-back clocks
    if (rst_n && iq_tready && iq_tvalid && after_gap && run_clocks + 1 == CatchUpSamples)
      input_cov.sample(1'b1);

    rst_n_last  <= rst_n;
    tready_last <= iq_tready;
    if (!rst_n) begin
      rx_reset_active <= 1'b0;
      outstanding <= 0;
      sample_seen <= 1'b0;
      since_sample <= 0;
      idle_clocks <= 0;
      run_clocks <= 0;
      after_gap <= 1'b0;
      aw_held <= 1'b0;
      w_held <= 1'b0;
    end else begin
      if (rst_n_last && tready_last && !iq_tready) rx_reset_active <= 1'b1;
      else if (iq_tready) rx_reset_active <= 1'b0;
      outstanding <= outstanding + int'(axi_awvalid && axi_awready) - int'(axi_bvalid && axi_bready);

      if (iq_tvalid && iq_tready) begin
        sample_seen  <= 1'b1;
        since_sample <= 0;
        idle_clocks  <= 0;
        run_clocks   <= run_clocks + 1;
        if (sample_seen && idle_clocks >= GapClocks) after_gap <= 1'b1;
      end else begin
        if (since_sample < RecentClocks) since_sample <= since_sample + 1;
        if (idle_clocks < GapClocks) idle_clocks <= idle_clocks + 1;
        run_clocks <= 0;
        after_gap  <= 1'b0;
      end

      if (aw_now && w_now) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
      end else begin
        aw_held <= aw_now;
        w_held <= w_now;
        aw_addr_held <= addr_now;
        w_data_held <= data_now;
      end
    end
  end

endmodule

bind bdg_top_tb bdg_top_cover cover_ports (
    .clk         (clk),
    .rst_n       (rst_n),
    .axil_awvalid(axil.awvalid),
    .axil_awready(axil.awready),
    .axil_awaddr (axil.awaddr),
    .axil_wvalid (axil.wvalid),
    .axil_wready (axil.wready),
    .axil_wdata  (axil.wdata),
    .axil_arvalid(axil.arvalid),
    .axi_awvalid (axi.awvalid),
    .axi_awready (axi.awready),
    .axi_wvalid  (axi.wvalid),
    .axi_bvalid  (axi.bvalid),
    .axi_bready  (axi.bready),
    .iq_tvalid   (iq.tvalid),
    .iq_tready   (iq.tready)
);
