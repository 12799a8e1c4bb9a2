// Phase detector and gain products of the carrier loop. Every derotated
// symbol gives one detector output, data-aided, decision-directed or Costas by
// its kind and the profile, and the three gain products that the loop filter
// shifts and adds. The multiplies are split into byte-wide halves over seven
// stages, and the unique-word rotation rides along to the loop filter. In PM
// mode the input is the carrier arm of a symbol, and the detector is its
// quadrature rail, with the in-phase sign taken out until the carrier check.
module bdg_pll_detector
  import bdg_pkg::*;
  import bdg_pll_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Gains and detector mode of the burst
    input bdg_gain_t pre_k1,
    input bdg_gain_t pre_k2,
    input bdg_gain_t pre_k3,
    input bdg_gain_t trk_k1,
    input bdg_gain_t trk_k2,
    input bdg_gain_t trk_k3,
    input logic      dd_mode,

    // Derotated symbol
    input logic                       z_valid,
    input logic signed [SYMBOL_W-1:0] z_i,
    input logic signed [SYMBOL_W-1:0] z_q,
    input side_t                      z_side,

    // Rotation decided at the last symbol of a unique word
    input logic [QUARTER_W-1:0] rot_now,

    output logic      error_valid,
    output loop_err_t loop_error,
    output logic      busy
);

  localparam int PARTIAL_W = SYMBOL_W + 9;
  localparam int DIFF_W = 2 * SYMBOL_W + 1;
  localparam int GAIN_PARTIAL_W = ERR_W + 9;
  localparam int GAINS = 3;

  // Signed high and unsigned low bytes of a multiplier
  function automatic logic signed [8:0] low_byte(logic [7:0] value);
    return $signed({1'b0, value});
  endfunction

  function automatic logic signed [ERR_W-1:0] sat_error(logic signed [2*ERR_W+1:0] value);
    if (value > (2 * ERR_W + 2)'(131071)) return 18'sd131071;
    if (value < -(2 * ERR_W + 2)'(131071)) return -18'sd131071;
    return ERR_W'(value);
  endfunction

  // Known symbol applied to the quadrature rail
  logic signed [SYMBOL_W:0] z_q_signed;
  assign z_q_signed = z_side.known ? -(SYMBOL_W + 1)'(z_q) : (SYMBOL_W + 1)'(z_q);

  logic d4_valid;
  side_t d4_side;
  logic signed [PARTIAL_W-1:0] d4_ii_high;
  logic signed [PARTIAL_W-1:0] d4_ii_low;
  logic signed [PARTIAL_W-1:0] d4_qq_high;
  logic signed [PARTIAL_W-1:0] d4_qq_low;
  logic signed [PARTIAL_W-1:0] d4_iq_high;
  logic signed [PARTIAL_W-1:0] d4_iq_low;
  logic signed [ERR_W-1:0] d4_da;
  logic signed [ERR_W-1:0] d4_dd_bpsk;
  logic signed [ERR_W-1:0] d4_dd_qpsk;

  logic d5_valid;
  side_t d5_side;
  logic [QUARTER_W-1:0] d5_rot;
  logic signed [2*SYMBOL_W-1:0] d5_iq;
  logic signed [DIFF_W-1:0] d5_diff;
  logic signed [ERR_W-1:0] d5_da;
  logic signed [ERR_W-1:0] d5_dd_bpsk;
  logic signed [ERR_W-1:0] d5_dd_qpsk;

  logic d6_valid;
  side_t d6_side;
  logic [QUARTER_W-1:0] d6_rot;
  logic signed [ERR_W-1:0] d6_da;
  logic signed [ERR_W-1:0] d6_dd_bpsk;
  logic signed [ERR_W-1:0] d6_dd_qpsk;
  logic signed [ERR_W:0] d6_costas_bpsk;
  logic signed [ERR_W+11:0] d6_qpsk_high;
  logic signed [ERR_W+11:0] d6_qpsk_low;

  logic d7_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The side record is carried whole to keep the stages alike
  side_t d7_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUARTER_W-1:0] d7_rot;
  logic signed [ERR_W-1:0] d7_da;
  logic signed [ERR_W-1:0] d7_dd_bpsk;
  logic signed [ERR_W-1:0] d7_dd_qpsk;
  logic signed [ERR_W:0] d7_costas_bpsk;
  logic signed [2*ERR_W+1:0] d7_costas_qpsk;

  logic d8_valid;
  logic d8_pre_gain;
  logic [QUARTER_W-1:0] d8_rot;
  // One copy of the detector output per gain, each read by that gain's two
  // products. The attribute stops synthesis from joining the equal copies back
  // into one register, whose bits would then drive all six products.
  (* keep *) logic signed [ERR_W-1:0] d8_error[GAINS];

  logic d9_valid;
  logic [QUARTER_W-1:0] d9_rot;
  logic signed [GAIN_PARTIAL_W-1:0] d9_high[GAINS];
  logic signed [GAIN_PARTIAL_W-1:0] d9_low[GAINS];
  logic [SHIFT_W-1:0] d9_shift[GAINS];

  assign busy = d4_valid || d5_valid || d6_valid || d7_valid || d8_valid || d9_valid || error_valid;

  logic signed [SYMBOL_W+1:0] p1;
  logic signed [SYMBOL_W+2:0] p2;
  assign p1 = (SYMBOL_W + 2)'(d5_iq >>> 14);
  assign p2 = (SYMBOL_W + 3)'(d5_diff >>> 14);

  // Detector output by symbol kind and mode
  logic signed [2*ERR_W+1:0] error_select;
  always_comb begin
    error_select = '0;
    if (d7_side.pm) begin
      if (d7_side.check) error_select = (2 * ERR_W + 2)'(d7_dd_bpsk);
      else error_select = (2 * ERR_W + 2)'(d7_da);
    end else
      case (d7_side.kind)
        KIND_PRE: error_select = (2 * ERR_W + 2)'(d7_da);
        KIND_UW:  error_select = '0;
        default: begin
          if (d7_side.qpsk) begin
            if (dd_mode) error_select = (2 * ERR_W + 2)'(d7_dd_qpsk);
            else error_select = -(d7_costas_qpsk >>> 14);
          end else begin
            if (dd_mode) error_select = (2 * ERR_W + 2)'(d7_dd_bpsk);
            else error_select = (2 * ERR_W + 2)'(d7_costas_bpsk);
          end
        end
      endcase
  end

  bdg_gain_t gain_set[GAINS];
  always_comb begin
    if (d8_pre_gain) begin
      gain_set[0] = pre_k1;
      gain_set[1] = pre_k2;
      gain_set[2] = pre_k3;
    end else begin
      gain_set[0] = trk_k1;
      gain_set[1] = trk_k2;
      gain_set[2] = trk_k3;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d4_valid <= 1'b0;
      d4_side <= '0;
      d4_ii_high <= '0;
      d4_ii_low <= '0;
      d4_qq_high <= '0;
      d4_qq_low <= '0;
      d4_iq_high <= '0;
      d4_iq_low <= '0;
      d4_da <= '0;
      d4_dd_bpsk <= '0;
      d4_dd_qpsk <= '0;
      d5_valid <= 1'b0;
      d5_side <= '0;
      d5_rot <= '0;
      d5_iq <= '0;
      d5_diff <= '0;
      d5_da <= '0;
      d5_dd_bpsk <= '0;
      d5_dd_qpsk <= '0;
      d6_valid <= 1'b0;
      d6_side <= '0;
      d6_rot <= '0;
      d6_da <= '0;
      d6_dd_bpsk <= '0;
      d6_dd_qpsk <= '0;
      d6_costas_bpsk <= '0;
      d6_qpsk_high <= '0;
      d6_qpsk_low <= '0;
      d7_valid <= 1'b0;
      d7_side <= '0;
      d7_rot <= '0;
      d7_da <= '0;
      d7_dd_bpsk <= '0;
      d7_dd_qpsk <= '0;
      d7_costas_bpsk <= '0;
      d7_costas_qpsk <= '0;
      d8_valid <= 1'b0;
      d8_pre_gain <= 1'b0;
      d8_rot <= '0;
      for (int g = 0; g < GAINS; g++) begin
        d8_error[g] <= '0;
      end
      d9_valid <= 1'b0;
      d9_rot   <= '0;
      for (int g = 0; g < GAINS; g++) begin
        d9_high[g]  <= '0;
        d9_low[g]   <= '0;
        d9_shift[g] <= '0;
      end
      error_valid <= 1'b0;
      loop_error  <= '0;
    end else begin
      // Partial products of the squares and the cross product
      d4_valid <= z_valid;
      d4_side <= z_side;
      d4_ii_high <= z_i * $signed(z_i[SYMBOL_W-1:8]);
      d4_ii_low <= z_i * low_byte(z_i[7:0]);
      d4_qq_high <= z_q * $signed(z_q[SYMBOL_W-1:8]);
      d4_qq_low <= z_q * low_byte(z_q[7:0]);
      d4_iq_high <= z_i * $signed(z_q[SYMBOL_W-1:8]);
      d4_iq_low <= z_i * low_byte(z_q[7:0]);
      d4_da <= ERR_W'(z_q_signed);
      d4_dd_bpsk <= z_i[SYMBOL_W-1] ? -ERR_W'(z_q) : ERR_W'(z_q);
      d4_dd_qpsk <= (z_i[SYMBOL_W-1] ? -ERR_W'(z_q) : ERR_W'(z_q))
          - (z_q[SYMBOL_W-1] ? -ERR_W'(z_i) : ERR_W'(z_i));

      // The quarter-turn decision of a unique word lands with its last symbol
      d5_valid <= d4_valid;
      d5_side <= d4_side;
      if (d4_side.pm) d5_rot <= d4_side.rot;
      else d5_rot <= (d4_side.corr_last && d4_side.corr_uw) ? rot_now : QUARTER_W'(0);
      d5_iq <= ((2 * SYMBOL_W)'(d4_iq_high) <<< 8) + (2 * SYMBOL_W)'(d4_iq_low);
      d5_diff <= (DIFF_W'(d4_ii_high) <<< 8) + DIFF_W'(d4_ii_low) - (DIFF_W'(d4_qq_high) <<< 8)
          - DIFF_W'(d4_qq_low);
      d5_da <= d4_da;
      d5_dd_bpsk <= d4_dd_bpsk;
      d5_dd_qpsk <= d4_dd_qpsk;

      // Costas terms, the QPSK product in halves
      d6_valid <= d5_valid;
      d6_side <= d5_side;
      d6_rot <= d5_rot;
      d6_da <= d5_da;
      d6_dd_bpsk <= d5_dd_bpsk;
      d6_dd_qpsk <= d5_dd_qpsk;
      d6_costas_bpsk <= (ERR_W + 1)'(d5_iq >>> 14);
      d6_qpsk_high <= p1 * $signed(p2[SYMBOL_W+2:8]);
      d6_qpsk_low <= p1 * low_byte(p2[7:0]);

      d7_valid <= d6_valid;
      d7_side <= d6_side;
      d7_rot <= d6_rot;
      d7_da <= d6_da;
      d7_dd_bpsk <= d6_dd_bpsk;
      d7_dd_qpsk <= d6_dd_qpsk;
      d7_costas_bpsk <= d6_costas_bpsk;
      d7_costas_qpsk <= ((2 * ERR_W + 2)'(d6_qpsk_high) <<< 8) + (2 * ERR_W + 2)'(d6_qpsk_low);

      // Detector output
      d8_valid <= d7_valid;
      d8_pre_gain <= d7_side.pre_gain;
      d8_rot <= d7_rot;
      for (int g = 0; g < GAINS; g++) begin
        d8_error[g] <= sat_error(error_select);
      end

      // Gain products in halves of the mantissa
      d9_valid <= d8_valid;
      d9_rot   <= d8_rot;
      for (int g = 0; g < GAINS; g++) begin
        d9_high[g]  <= d8_error[g] * low_byte(gain_set[g].mant[15:8]);
        d9_low[g]   <= d8_error[g] * low_byte(gain_set[g].mant[7:0]);
        d9_shift[g] <= gain_set[g].shift;
      end

      error_valid <= d9_valid;
      loop_error.product1 <= (GAIN_PRODUCT_W'(d9_high[0]) <<< 8) + GAIN_PRODUCT_W'(d9_low[0]);
      loop_error.product2 <= (GAIN_PRODUCT_W'(d9_high[1]) <<< 8) + GAIN_PRODUCT_W'(d9_low[1]);
      loop_error.product3 <= (GAIN_PRODUCT_W'(d9_high[2]) <<< 8) + GAIN_PRODUCT_W'(d9_low[2]);
      loop_error.shift1 <= d9_shift[0];
      loop_error.shift2 <= d9_shift[1];
      loop_error.shift3 <= d9_shift[2];
      loop_error.rot <= d9_rot;
    end
  end

endmodule
