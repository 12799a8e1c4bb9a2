// Scales a vector down by a common power of two until both rails fit in
// OUT_W bits, for a CORDIC that only needs its angle; one clock
module bdg_cmb_be_norm #(
    parameter int IN_W  = 58,
    parameter int OUT_W = 25
) (
    input  logic                    clk,
    input  logic signed [ IN_W-1:0] x_in,
    input  logic signed [ IN_W-1:0] y_in,
    output logic signed [OUT_W-1:0] x_out,
    output logic signed [OUT_W-1:0] y_out
);

  localparam int SHIFT_W = $clog2(IN_W);

  logic [IN_W-1:0] spread;
  logic [SHIFT_W-1:0] shift;

  // Bits that differ from the sign, on either rail
  assign spread = (x_in ^ {IN_W{x_in[IN_W-1]}}) | (y_in ^ {IN_W{y_in[IN_W-1]}});

  always_comb begin
    shift = '0;
    for (int b = OUT_W - 1; b < IN_W; b++) begin
      if (spread[b]) begin
        shift = SHIFT_W'(b - OUT_W + 2);
      end
    end
  end

  always_ff @(posedge clk) begin
    x_out <= OUT_W'(x_in >>> shift);
    y_out <= OUT_W'(y_in >>> shift);
  end

endmodule
