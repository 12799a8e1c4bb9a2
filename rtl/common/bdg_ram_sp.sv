// Single-port RAM wrapper
module bdg_ram_sp #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef BDG_RAM_MACROS
  // Larger arrays are tiled from the PDK's single-port macros
  localparam int FLOP_LIMIT = 4096;

  if (DEPTH * WIDTH > FLOP_LIMIT) begin : g_macro
    bdg_ram_sp_tiled #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiled (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flops
    bdg_ram_sp_model #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_model (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end
`else
  bdg_ram_sp_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`endif

endmodule
