// Behavioural 1R1W RAM, contents undefined after power-up
// A read and a write to the same address in one clock return the old data.
module bdg_ram_1r1w_model #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam logic [ADDR_W:0] SIZE = (ADDR_W + 1)'(DEPTH);
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem[DEPTH];

  // A depth short of a power of two leaves addresses past the last word. We
  // read the last word there, so no read leaves the array, and the caller's
  // checker refuses such an address.
  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data <= ({1'b0, rd_addr} < SIZE) ? mem[rd_addr] : mem[LAST];
    end
  end

endmodule
