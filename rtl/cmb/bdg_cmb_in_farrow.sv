// Cubic Lagrange interpolator in Farrow form for one rail. The taps are at
// -1, 0, 1 and 2 and the fraction mu is in units of 2^-16. The coefficients
// are kept six times too large so they stay integers, and the sixth is taken
// at the end by 10,923 / 2^16. One multiply and one add per clock; the
// result comes out six clocks after the taps.
module bdg_cmb_in_farrow
  import bdg_pkg::*;
(
    input logic clk,

    input logic signed [IQ_IN_W-1:0] tap_before,
    input logic signed [IQ_IN_W-1:0] tap_at,
    input logic signed [IQ_IN_W-1:0] tap_after,
    input logic signed [IQ_IN_W-1:0] tap_second,
    input logic        [       15:0] mu,

    output logic signed [IQ_IN_W-1:0] value
);

  localparam int K_W = 20;
  localparam int H_W = 22;
  localparam int STAGES = 5;
  localparam int SIXTH = 10923;
  localparam int SIXTH_W = 15;
  localparam int MAX = 2 ** (IQ_IN_W - 1) - 1;
  localparam int MIN = -(2 ** (IQ_IN_W - 1));

  logic signed [IQ_IN_W-1:0] centre[STAGES-1];
  logic [15:0] fraction[STAGES-2];

  always_ff @(posedge clk) begin
    centre[0]   <= tap_at;
    fraction[0] <= mu;
    for (int stage = 1; stage < STAGES - 1; stage++) begin
      centre[stage] <= centre[stage-1];
    end
    for (int stage = 1; stage < STAGES - 2; stage++) begin
      fraction[stage] <= fraction[stage-1];
    end
  end

  // Six times the coefficients
  logic signed [K_W-1:0] k3;
  logic signed [K_W-1:0] k2;
  logic signed [K_W-1:0] k1 [2];

  always_ff @(posedge clk) begin
    k3 <= K_W'(tap_second) - K_W'(tap_before) + K_W'(3) * (K_W'(tap_at) - K_W'(tap_after));
    k2 <= K_W'(3) * (K_W'(tap_before) + K_W'(tap_after)) - K_W'(6) * K_W'(tap_at);
    k1[0] <= K_W'(6) * K_W'(tap_after) - K_W'(2) * K_W'(tap_before) - K_W'(3) * K_W'(tap_at) -
        K_W'(tap_second);
    k1[1] <= k1[0];
  end

  // Horner steps
  function automatic logic signed [H_W-1:0] scale(logic signed [H_W-1:0] factor, logic [15:0] frac);
    logic signed [H_W+16:0] product;
    product = factor * $signed({1'b0, frac});
    return H_W'(product >>> 16);
  endfunction

  logic signed [H_W-1:0] h2;
  logic signed [H_W-1:0] h1;
  logic signed [H_W-1:0] h0;

  always_ff @(posedge clk) begin
    h2 <= H_W'(k2) + scale(H_W'(k3), fraction[0]);
    h1 <= H_W'(k1[1]) + scale(h2, fraction[1]);
    h0 <= scale(h1, fraction[2]);
  end

  // Sixth, rounded, and saturation
  logic signed [H_W+SIXTH_W:0] sixth_product;
  logic signed [H_W:0] sum;

  always_comb begin
    sixth_product = h0 * $signed((SIXTH_W + 1)'(SIXTH)) + (H_W + SIXTH_W + 1)'(32768);
  end

  always_ff @(posedge clk) begin
    sum <= (H_W + 1)'(centre[STAGES-2]) + (H_W + 1)'(sixth_product >>> 16);
    value <= sum > (H_W + 1)'(MAX) ? IQ_IN_W'(MAX) : sum < (H_W + 1)'(MIN) ? IQ_IN_W'(MIN) :
        IQ_IN_W'(sum);
  end

endmodule
