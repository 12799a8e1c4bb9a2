// Cubic Lagrange Farrow interpolator for both rails, evaluated in Horner form.
// Each multiply by mu is split four ways, the operand in two halves and mu in
// two bytes, and the next stage adds the four short products together with the
// following coefficient. No stage holds more than a short product or one
// five-input add. The output is six times the interpolated sample, which keeps
// the 1/6 of the cubic coefficients out of the datapath. Partial sums carry
// four fraction bits.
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

  localparam int RAILS = 2;
  localparam int PARTS = 4;
  localparam int COEF_W = 16;
  localparam int BYTE_W = 9;
  localparam int V1_W = 22;
  localparam int V2_W = 24;
  localparam int HALF0_W = COEF_W / 2;
  localparam int HALF1_W = V1_W / 2;
  localparam int HALF2_W = V2_W / 2;
  localparam int P1_W = HALF0_W + 1 + BYTE_W;
  localparam int P2_W = HALF1_W + 1 + BYTE_W;
  localparam int P3_W = HALF2_W + 1 + BYTE_W;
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

  // Rails 0 and 1 are I and Q
  logic signed [SAMPLE_W-1:0] rail_old [RAILS];
  logic signed [SAMPLE_W-1:0] rail_base[RAILS];
  logic signed [SAMPLE_W-1:0] rail_next[RAILS];
  logic signed [SAMPLE_W-1:0] rail_far [RAILS];
  assign rail_old[0]  = tap_old.i;
  assign rail_old[1]  = tap_old.q;
  assign rail_base[0] = tap_base.i;
  assign rail_base[1] = tap_base.q;
  assign rail_next[0] = tap_next.i;
  assign rail_next[1] = tap_next.q;
  assign rail_far[0]  = tap_far.i;
  assign rail_far[1]  = tap_far.q;

  logic [15:0] mu_pipe[5];
  logic [5:0] valid_pipe;

  // Products are indexed {operand half, mu byte}: 0 high x high, 1 high x
  // low, 2 low x high, 3 low x low
  coef_t s1[RAILS];
  logic signed [P1_W-1:0] s2_part[RAILS][PARTS];
  coef_t s2[RAILS];
  logic signed [V1_W-1:0] s3_v[RAILS];
  coef_t s3[RAILS];
  logic signed [P2_W-1:0] s4_part[RAILS][PARTS];
  /* verilator lint_off UNUSEDSIGNAL */
  // The last coefficient records are carried whole, later stages use fewer fields
  coef_t s4[RAILS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [V2_W-1:0] s5_v[RAILS];
  logic signed [COEF_W-1:0] s5_c0[RAILS];
  logic signed [P3_W-1:0] s6_part[RAILS][PARTS];
  logic signed [COEF_W-1:0] s6_c0[RAILS];

  // Each sum is exact before its shift, so splitting the products changes no bit
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below each shift only carry into the kept part
  logic signed [S1_W-1:0] v1[RAILS];
  logic signed [S2_W-1:0] v2[RAILS];
  logic signed [S3_W-1:0] v3[RAILS];
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      v1[r] = (S1_W'(s2_part[r][0]) <<< (HALF0_W + 8)) + (S1_W'(s2_part[r][1]) <<< HALF0_W)
          + (S1_W'(s2_part[r][2]) <<< 8) + S1_W'(s2_part[r][3]) + (S1_W'(s2[r].c2) <<< 16);
      v2[r] = (S2_W'(s4_part[r][0]) <<< (HALF1_W + 8)) + (S2_W'(s4_part[r][1]) <<< HALF1_W)
          + (S2_W'(s4_part[r][2]) <<< 8) + S2_W'(s4_part[r][3]) + (S2_W'(s4[r].c1) <<< 20);
      v3[r] = (S3_W'(s6_part[r][0]) <<< (HALF2_W + 8)) + (S3_W'(s6_part[r][1]) <<< HALF2_W)
          + (S3_W'(s6_part[r][2]) <<< 8) + S3_W'(s6_part[r][3])
          + ((S3_W'(s6_c0[r]) <<< 20) | (S3_W'(1) <<< 19));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      for (int s = 0; s < 5; s++) mu_pipe[s] <= '0;
      for (int r = 0; r < RAILS; r++) begin
        s1[r] <= '0;
        s2[r] <= '0;
        s3_v[r] <= '0;
        s3[r] <= '0;
        s4[r] <= '0;
        s5_v[r] <= '0;
        s5_c0[r] <= '0;
        s6_c0[r] <= '0;
        for (int p = 0; p < PARTS; p++) begin
          s2_part[r][p] <= '0;
          s4_part[r][p] <= '0;
          s6_part[r][p] <= '0;
        end
      end
      out_valid <= 1'b0;
      out_i <= '0;
      out_q <= '0;
    end else begin
      valid_pipe <= {valid_pipe[4:0], in_valid};
      mu_pipe[0] <= mu;
      for (int s = 1; s < 5; s++) mu_pipe[s] <= mu_pipe[s-1];

      for (int r = 0; r < RAILS; r++) begin
        // Coefficients
        s1[r] <= coefficients(rail_old[r], rail_base[r], rail_next[r], rail_far[r]);

        // c3 mu
        s2_part[r][0] <= $signed(s1[r].c3[COEF_W-1:HALF0_W]) * mu_byte(mu_pipe[0][15:8]);
        s2_part[r][1] <= $signed(s1[r].c3[COEF_W-1:HALF0_W]) * mu_byte(mu_pipe[0][7:0]);
        s2_part[r][2] <= $signed({1'b0, s1[r].c3[HALF0_W-1:0]}) * mu_byte(mu_pipe[0][15:8]);
        s2_part[r][3] <= $signed({1'b0, s1[r].c3[HALF0_W-1:0]}) * mu_byte(mu_pipe[0][7:0]);
        s2[r] <= s1[r];

        // + c2
        s3_v[r] <= V1_W'(v1[r] >>> 12);
        s3[r] <= s2[r];

        // x mu
        s4_part[r][0] <= $signed(s3_v[r][V1_W-1:HALF1_W]) * mu_byte(mu_pipe[2][15:8]);
        s4_part[r][1] <= $signed(s3_v[r][V1_W-1:HALF1_W]) * mu_byte(mu_pipe[2][7:0]);
        s4_part[r][2] <= $signed({1'b0, s3_v[r][HALF1_W-1:0]}) * mu_byte(mu_pipe[2][15:8]);
        s4_part[r][3] <= $signed({1'b0, s3_v[r][HALF1_W-1:0]}) * mu_byte(mu_pipe[2][7:0]);
        s4[r] <= s3[r];

        // + c1
        s5_v[r] <= V2_W'(v2[r] >>> 16);
        s5_c0[r] <= s4[r].c0;

        // x mu
        s6_part[r][0] <= $signed(s5_v[r][V2_W-1:HALF2_W]) * mu_byte(mu_pipe[4][15:8]);
        s6_part[r][1] <= $signed(s5_v[r][V2_W-1:HALF2_W]) * mu_byte(mu_pipe[4][7:0]);
        s6_part[r][2] <= $signed({1'b0, s5_v[r][HALF2_W-1:0]}) * mu_byte(mu_pipe[4][15:8]);
        s6_part[r][3] <= $signed({1'b0, s5_v[r][HALF2_W-1:0]}) * mu_byte(mu_pipe[4][7:0]);
        s6_c0[r] <= s5_c0[r];
      end

      // + c0, round and saturate
      out_valid <= valid_pipe[5];
      out_i <= saturate(OUT_W'(v3[0] >>> 20));
      out_q <= saturate(OUT_W'(v3[1] >>> 20));
    end
  end

endmodule
