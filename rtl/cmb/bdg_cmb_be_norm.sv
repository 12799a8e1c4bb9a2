// Scales a vector by a common power of two so that the larger rail fills
// OUT_W bits, for a CORDIC that only needs its angle. The input must hold
// still for two clocks: the shift is found in the first and applied in the
// second.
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

  localparam int SHIFT_W = $clog2(IN_W + 1);

  logic [   IN_W-1:0] spread;
  logic [SHIFT_W-1:0] right;
  logic [SHIFT_W-1:0] left;
  logic [SHIFT_W-1:0] right_held;
  logic [SHIFT_W-1:0] left_held;

  // Bits that differ from the sign, on either rail
  assign spread = (x_in ^ {IN_W{x_in[IN_W-1]}}) | (y_in ^ {IN_W{y_in[IN_W-1]}});

  // The highest such bit ends up just below the output's sign bit
  always_comb begin
    right = '0;
    left  = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (spread[b]) begin
        if (b >= OUT_W - 2) begin
          right = SHIFT_W'(b - OUT_W + 2);
          left  = '0;
        end else begin
          right = '0;
          left  = SHIFT_W'(OUT_W - 2 - b);
        end
      end
    end
  end

  // Only one of the two shifts is ever nonzero, so they run side by side
  always_ff @(posedge clk) begin
    right_held <= right;
    left_held  <= left;
    if (left_held != '0) begin
      x_out <= OUT_W'(x_in <<< left_held);
      y_out <= OUT_W'(y_in <<< left_held);
    end else begin
      x_out <= OUT_W'(x_in >>> right_held);
      y_out <= OUT_W'(y_in >>> right_held);
    end
  end

endmodule
