// Cubic Lagrange Farrow interpolator for both rails, evaluated in Horner form.
// Each multiply by mu is split into two partial products on the high and low
// bytes of mu, and the next stage adds them together with the following
// coefficient, so no stage holds more than a short product or one three-input
// add. The output is six times the interpolated sample, which keeps the 1/6 of
// the cubic coefficients out of the datapath. Partial sums carry four fraction
// bits.
module bdg_tim_farrow
  import bdg_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic        [        15:0] mu,
    input  bdg_sample_t                tap_old,
    input  bdg_sample_t                tap_base,
    input  bdg_sample_t                tap_next,
    input  bdg_sample_t                tap_far,
    output logic                       out_valid,
    output logic signed [SYMBOL_W-1:0] out_i,
    output logic signed [SYMBOL_W-1:0] out_q
);

  localparam int COEF_W = 16;
  localparam int BYTE_W = 9;
  localparam int V1_W = 22;
  localparam int V2_W = 24;
  localparam int P1_W = COEF_W + BYTE_W;
  localparam int P2_W = V1_W + BYTE_W;
  localparam int P3_W = V2_W + BYTE_W;
  localparam int S1_W = COEF_W + 18;
  localparam int S2_W = V1_W + 18;
  localparam int S3_W = V2_W + 18;
  localparam int OUT_W = 22;

  typedef struct packed {
    logic signed [COEF_W-1:0] c3;
    logic signed [COEF_W-1:0] c2;
    logic signed [COEF_W-1:0] c1;
    logic signed [COEF_W-1:0] c0;
  } coef_t;

  function automatic coef_t coefficients(
      logic signed [SAMPLE_W-1:0] d, logic signed [SAMPLE_W-1:0] a, logic signed [SAMPLE_W-1:0] b,
      logic signed [SAMPLE_W-1:0] c);
    coef_t r;
    logic signed [COEF_W-1:0] dw;
    logic signed [COEF_W-1:0] aw;
    logic signed [COEF_W-1:0] bw;
    logic signed [COEF_W-1:0] cw;
    dw   = COEF_W'(d);
    aw   = COEF_W'(a);
    bw   = COEF_W'(b);
    cw   = COEF_W'(c);
    r.c3 = -dw + 16'sd3 * aw - 16'sd3 * bw + cw;
    r.c2 = 16'sd3 * dw - 16'sd6 * aw + 16'sd3 * bw;
    r.c1 = -16'sd2 * dw - 16'sd3 * aw + 16'sd6 * bw - cw;
    r.c0 = 16'sd6 * aw;
    return r;
  endfunction

  function automatic logic signed [SYMBOL_W-1:0] saturate(logic signed [OUT_W-1:0] value);
    if (value > OUT_W'(32767)) return 16'sd32767;
    if (value < -OUT_W'(32768)) return -16'sd32768;
    return SYMBOL_W'(value);
  endfunction

  function automatic logic signed [BYTE_W-1:0] mu_byte(logic [7:0] value);
    return $signed({1'b0, value});
  endfunction

  logic [15:0] mu_pipe[5];
  logic [5:0] valid_pipe;

  coef_t s1_i;
  coef_t s1_q;
  logic signed [P1_W-1:0] s2_high_i;
  logic signed [P1_W-1:0] s2_high_q;
  logic signed [P1_W-1:0] s2_low_i;
  logic signed [P1_W-1:0] s2_low_q;
  coef_t s2_i;
  coef_t s2_q;
  logic signed [V1_W-1:0] s3_v_i;
  logic signed [V1_W-1:0] s3_v_q;
  coef_t s3_i;
  coef_t s3_q;
  logic signed [P2_W-1:0] s4_high_i;
  logic signed [P2_W-1:0] s4_high_q;
  logic signed [P2_W-1:0] s4_low_i;
  logic signed [P2_W-1:0] s4_low_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The last coefficient records are carried whole, later stages use fewer fields
  coef_t s4_i;
  coef_t s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [V2_W-1:0] s5_v_i;
  logic signed [V2_W-1:0] s5_v_q;
  logic signed [COEF_W-1:0] s5_c0_i;
  logic signed [COEF_W-1:0] s5_c0_q;
  logic signed [P3_W-1:0] s6_high_i;
  logic signed [P3_W-1:0] s6_high_q;
  logic signed [P3_W-1:0] s6_low_i;
  logic signed [P3_W-1:0] s6_low_q;
  logic signed [COEF_W-1:0] s6_c0_i;
  logic signed [COEF_W-1:0] s6_c0_q;

  // Each sum is exact before its shift, so splitting mu changes no bit
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below each shift only carry into the kept part
  logic signed [S1_W-1:0] v1_i;
  logic signed [S1_W-1:0] v1_q;
  logic signed [S2_W-1:0] v2_i;
  logic signed [S2_W-1:0] v2_q;
  logic signed [S3_W-1:0] v3_i;
  logic signed [S3_W-1:0] v3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  assign v1_i = (S1_W'(s2_high_i) <<< 8) + S1_W'(s2_low_i) + (S1_W'(s2_i.c2) <<< 16);
  assign v1_q = (S1_W'(s2_high_q) <<< 8) + S1_W'(s2_low_q) + (S1_W'(s2_q.c2) <<< 16);
  assign v2_i = (S2_W'(s4_high_i) <<< 8) + S2_W'(s4_low_i) + (S2_W'(s4_i.c1) <<< 20);
  assign v2_q = (S2_W'(s4_high_q) <<< 8) + S2_W'(s4_low_q) + (S2_W'(s4_q.c1) <<< 20);
  assign v3_i = (S3_W'(s6_high_i) <<< 8) + S3_W'(s6_low_i)
      + ((S3_W'(s6_c0_i) <<< 20) | (S3_W'(1) <<< 19));
  assign v3_q = (S3_W'(s6_high_q) <<< 8) + S3_W'(s6_low_q)
      + ((S3_W'(s6_c0_q) <<< 20) | (S3_W'(1) <<< 19));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      for (int s = 0; s < 5; s++) mu_pipe[s] <= '0;
      s1_i <= '0;
      s1_q <= '0;
      s2_high_i <= '0;
      s2_high_q <= '0;
      s2_low_i <= '0;
      s2_low_q <= '0;
      s2_i <= '0;
      s2_q <= '0;
      s3_v_i <= '0;
      s3_v_q <= '0;
      s3_i <= '0;
      s3_q <= '0;
      s4_high_i <= '0;
      s4_high_q <= '0;
      s4_low_i <= '0;
      s4_low_q <= '0;
      s4_i <= '0;
      s4_q <= '0;
      s5_v_i <= '0;
      s5_v_q <= '0;
      s5_c0_i <= '0;
      s5_c0_q <= '0;
      s6_high_i <= '0;
      s6_high_q <= '0;
      s6_low_i <= '0;
      s6_low_q <= '0;
      s6_c0_i <= '0;
      s6_c0_q <= '0;
      out_valid <= 1'b0;
      out_i <= '0;
      out_q <= '0;
    end else begin
      valid_pipe <= {valid_pipe[4:0], in_valid};
      mu_pipe[0] <= mu;
      for (int s = 1; s < 5; s++) mu_pipe[s] <= mu_pipe[s-1];

      // Coefficients
      s1_i <= coefficients(tap_old.i, tap_base.i, tap_next.i, tap_far.i);
      s1_q <= coefficients(tap_old.q, tap_base.q, tap_next.q, tap_far.q);

      // c3 mu
      s2_high_i <= s1_i.c3 * mu_byte(mu_pipe[0][15:8]);
      s2_high_q <= s1_q.c3 * mu_byte(mu_pipe[0][15:8]);
      s2_low_i <= s1_i.c3 * mu_byte(mu_pipe[0][7:0]);
      s2_low_q <= s1_q.c3 * mu_byte(mu_pipe[0][7:0]);
      s2_i <= s1_i;
      s2_q <= s1_q;

      // + c2
      s3_v_i <= V1_W'(v1_i >>> 12);
      s3_v_q <= V1_W'(v1_q >>> 12);
      s3_i <= s2_i;
      s3_q <= s2_q;

      // x mu
      s4_high_i <= s3_v_i * mu_byte(mu_pipe[2][15:8]);
      s4_high_q <= s3_v_q * mu_byte(mu_pipe[2][15:8]);
      s4_low_i <= s3_v_i * mu_byte(mu_pipe[2][7:0]);
      s4_low_q <= s3_v_q * mu_byte(mu_pipe[2][7:0]);
      s4_i <= s3_i;
      s4_q <= s3_q;

      // + c1
      s5_v_i <= V2_W'(v2_i >>> 16);
      s5_v_q <= V2_W'(v2_q >>> 16);
      s5_c0_i <= s4_i.c0;
      s5_c0_q <= s4_q.c0;

      // x mu
      s6_high_i <= s5_v_i * mu_byte(mu_pipe[4][15:8]);
      s6_high_q <= s5_v_q * mu_byte(mu_pipe[4][15:8]);
      s6_low_i <= s5_v_i * mu_byte(mu_pipe[4][7:0]);
      s6_low_q <= s5_v_q * mu_byte(mu_pipe[4][7:0]);
      s6_c0_i <= s5_c0_i;
      s6_c0_q <= s5_c0_q;

      // + c0, round and saturate
      out_valid <= valid_pipe[5];
      out_i <= saturate(OUT_W'(v3_i >>> 20));
      out_q <= saturate(OUT_W'(v3_q >>> 20));
    end
  end

endmodule
