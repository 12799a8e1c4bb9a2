// Single-port macro behaviour: one-cycle read, contents unknown at power-up.
// The macro library gives no read data for a write cycle, so rd_out goes to X
// then; an unknown enable, write or address spoils what it could have touched.
module bdg_gates_ram_sp #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 39
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end

    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
        mem[addr_in] <= wd_in;
      end else if (!$isunknown(addr_in)) begin
        mem[addr_in] <= 'x;
      end else begin
        for (int index = 0; index < DEPTH; index++) mem[index] <= 'x;
      end
    end
  end

endmodule
