// Single-port RAM built from fakeram7 macros: 256 x 256 tiles for wide
// arrays, 2048 x 39 tiles for deep narrow ones. Rows are selected by the high
// address bits, and the read mux uses the row registered with the read.
module bdg_ram_sp_tiled #(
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

  localparam bit WIDE = WIDTH >= 128;
  localparam int TILE_DEPTH = WIDE ? 256 : 2048;
  localparam int TILE_WIDTH = WIDE ? 256 : 39;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int PADDED = COLS * TILE_WIDTH;

  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] row_read;
  logic [TILE_ADDR_W-1:0] tile_addr;
  logic [PADDED-1:0] wdata_padded;
  logic [ROWS-1:0][PADDED-1:0] row_data;

  if (ROWS > 1) begin : g_rows
    assign row = addr[ADDR_W-1:TILE_ADDR_W];
    assign tile_addr = addr[TILE_ADDR_W-1:0];
  end else begin : g_one_row
    assign row = '0;
    assign tile_addr = TILE_ADDR_W'(addr);
  end

  assign wdata_padded = PADDED'(wdata);

  always_ff @(posedge clk) begin
    if (en && !we) begin
      row_read <= row;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (WIDE) begin : g_wide
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_deep
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  assign rdata = row_data[row_read][WIDTH-1:0];

endmodule
