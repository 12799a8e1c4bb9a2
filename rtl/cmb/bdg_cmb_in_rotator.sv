// Fringe rotator: multiplies B by exp(-j 2 pi theta / 2^32). Cosine and sine
// come from the front end's quarter-wave table at 1,024 points per turn,
// corrected to first order with the next 13 phase bits, exactly as the front
// end's NCO makes them. The phase enters three clocks ahead of its sample and
// the rotated sample comes out three clocks after the sample.
module bdg_cmb_in_rotator
  import bdg_pkg::*;
(
    input logic clk,

    // The phase bits below the residual are beneath the table's precision
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CMB_THETA_W-1:0] theta,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic signed [IQ_IN_W-1:0] in_i,
    input logic signed [IQ_IN_W-1:0] in_q,

    output logic signed [IQ_IN_W-1:0] out_i,
    output logic signed [IQ_IN_W-1:0] out_q
);

  localparam int AMP_W = 16;
  localparam int AMP_MAX = 2 ** (AMP_W - 1) - 1;
  localparam int STEP_W = 8;
  localparam int RESIDUAL_W = 13;
  localparam int ANGLE_W = 13;
  localparam int TWO_PI_W = 16;
  localparam logic [TWO_PI_W-1:0] TWO_PI_SCALED = TWO_PI_W'(51472);
  localparam int FINE_W = AMP_W + 20 + 2;
  localparam int PRODUCT_W = 2 * AMP_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int OUT_MAX = 2 ** (IQ_IN_W - 1) - 1;
  localparam int OUT_MIN = -(2 ** (IQ_IN_W - 1));

  // Table lookup and residual angle
  logic [1:0] quadrant;
  logic [STEP_W-1:0] step;
  logic [RESIDUAL_W-1:0] residual;
  logic [AMP_W-1:0] table_direct;
  logic [AMP_W-1:0] table_mirror;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RESIDUAL_W+TWO_PI_W-1:0] angle_product;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    quadrant = theta[31:30];
    step = theta[29:22];
    residual = theta[21:9];
    angle_product = (RESIDUAL_W + TWO_PI_W)'(residual) * (RESIDUAL_W + TWO_PI_W)'(TWO_PI_SCALED);
  end

  bdg_fe_sin_table u_table_direct (
      .index({1'b0, step}),
      .value(table_direct)
  );

  bdg_fe_sin_table u_table_mirror (
      .index((STEP_W + 1)'(1 << STEP_W) - {1'b0, step}),
      .value(table_mirror)
  );

  logic signed [AMP_W-1:0] coarse_sin;
  logic signed [AMP_W-1:0] coarse_cos;
  logic signed [ANGLE_W:0] angle;
  logic signed [ANGLE_W:0] negated_angle;

  always_ff @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        coarse_sin <= $signed(table_direct);
        coarse_cos <= $signed(table_mirror);
      end
      2'd1: begin
        coarse_sin <= $signed(table_mirror);
        coarse_cos <= -$signed(table_direct);
      end
      2'd2: begin
        coarse_sin <= -$signed(table_direct);
        coarse_cos <= -$signed(table_mirror);
      end
      default: begin
        coarse_sin <= -$signed(table_mirror);
        coarse_cos <= $signed(table_direct);
      end
    endcase
    angle <= $signed({1'b0, angle_product[TWO_PI_W+:ANGLE_W]});
    negated_angle <= -$signed({1'b0, angle_product[TWO_PI_W+:ANGLE_W]});
  end

  // First-order correction and clamp. Each product reads its own copy of the
  // angle and of cos and sin to keep fan-out low. One copy of each is negated
  // because synthesis merges equal registers, so only the lowest bit, which
  // negation leaves alone, is still shared.
  logic signed [FINE_W-1:0] fine_sin;
  logic signed [FINE_W-1:0] fine_cos;
  logic signed [ AMP_W-1:0] nco_sin;
  logic signed [ AMP_W-1:0] nco_cos;
  logic signed [ AMP_W-1:0] negated_sin;
  logic signed [ AMP_W-1:0] negated_cos;

  always_ff @(posedge clk) begin
    fine_sin <= (FINE_W'(coarse_sin) <<< 20) + FINE_W'(524288) + FINE_W'(coarse_cos) * FINE_W'(angle);
    fine_cos <= (FINE_W'(coarse_cos) <<< 20) + FINE_W'(524287) + FINE_W'(coarse_sin) * FINE_W'(negated_angle);
  end

  function automatic logic signed [AMP_W-1:0] clamp_amplitude(logic signed [FINE_W-1:0] fine);
    logic signed [FINE_W-21:0] whole;
    whole = (FINE_W - 20)'(fine >>> 20);
    if (whole > (FINE_W - 20)'(AMP_MAX)) begin
      return AMP_W'(AMP_MAX);
    end else if (whole < -(FINE_W - 20)'(AMP_MAX)) begin
      return -AMP_W'(AMP_MAX);
    end
    return AMP_W'(whole);
  endfunction

  always_ff @(posedge clk) begin
    nco_sin <= clamp_amplitude(fine_sin);
    nco_cos <= clamp_amplitude(fine_cos);
    negated_sin <= -clamp_amplitude(fine_sin);
    negated_cos <= -clamp_amplitude(fine_cos);
  end

  // Complex multiply by cos - j sin, rounded at 2^-15
  logic signed [PRODUCT_W-1:0] i_negated_cos;
  logic signed [PRODUCT_W-1:0] q_sin;
  logic signed [PRODUCT_W-1:0] q_cos;
  logic signed [PRODUCT_W-1:0] i_negated_sin;
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;

  always_ff @(posedge clk) begin
    i_negated_cos <= in_i * negated_cos;
    q_sin <= in_q * nco_sin;
    q_cos <= in_q * nco_cos;
    i_negated_sin <= in_i * negated_sin;
    sum_i <= SUM_W'(q_sin) - SUM_W'(i_negated_cos) + SUM_W'(16384);
    sum_q <= SUM_W'(q_cos) + SUM_W'(i_negated_sin) + SUM_W'(16384);
  end

  function automatic logic signed [IQ_IN_W-1:0] saturate(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-16:0] whole;
    whole = (SUM_W - 15)'(sum >>> 15);
    if (whole > (SUM_W - 15)'(OUT_MAX)) begin
      return IQ_IN_W'(OUT_MAX);
    end else if (whole < (SUM_W - 15)'(OUT_MIN)) begin
      return IQ_IN_W'(OUT_MIN);
    end
    return IQ_IN_W'(whole);
  endfunction

  always_ff @(posedge clk) begin
    out_i <= saturate(sum_i);
    out_q <= saturate(sum_q);
  end

endmodule
