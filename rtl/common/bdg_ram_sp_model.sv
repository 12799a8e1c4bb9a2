// Behavioural single-port RAM, contents undefined after power-up
module bdg_ram_sp_model #(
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

  localparam int ADDR_W = $clog2(DEPTH);
  localparam logic [ADDR_W:0] SIZE = (ADDR_W + 1)'(DEPTH);
  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem[DEPTH];

  // A depth short of a power of two leaves addresses past the last word. We
  // read the last word there, so no read leaves the array, and the caller's
  // checker refuses such an address.
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= ({1'b0, addr} < SIZE) ? mem[addr] : mem[LAST];
      end
    end
  end

endmodule
