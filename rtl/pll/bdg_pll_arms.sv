// Carrier and data arms of the carrier loop in PM mode. The derotated chips
// of each symbol are summed once as they are and once with alternating signs.
// At the symbol's last chip both sums are scaled to the symbol rails. The
// carrier arm is negated when the symbol carries the half-turn flag, the data
// arm when exactly one of that flag and the data sign is set, and the data arm
// is turned by -90 degrees into the output symbol. The in-phase carrier arm of
// the first 64 preamble symbols is summed for the carrier check.
module bdg_pll_arms
  import bdg_pkg::*;
  import bdg_pll_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic [SCALE_W-1:0] scale,

    // Derotated chip
    input logic                       z_valid,
    input logic signed [SYMBOL_W-1:0] z_i,
    input logic signed [SYMBOL_W-1:0] z_q,
    input side_t                      z_side,

    // Symbol
    output logic                       arm_valid,
    output logic signed [SYMBOL_W-1:0] carrier_i,
    output logic signed [SYMBOL_W-1:0] carrier_q,
    output logic signed [SYMBOL_W-1:0] out_i,
    output logic signed [SYMBOL_W-1:0] out_q,
    output side_t                      arm_side,
    output logic                       busy,

    // Carrier check
    output logic checked,
    output logic half_turn
);

  function automatic logic signed [SYMBOL_W-1:0] scale_arm(logic signed [ARM_W-1:0] value,
                                                           logic [SCALE_W-1:0] shift);
    logic signed [ARM_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > ARM_W'(32767)) return 16'sd32767;
    if (shifted < -ARM_W'(32768)) return -16'sd32768;
    return SYMBOL_W'(shifted);
  endfunction

  function automatic logic signed [SYMBOL_W-1:0] negate(logic signed [SYMBOL_W-1:0] value);
    return (value == -16'sd32768) ? 16'sd32767 : -value;
  endfunction

  // Chip sums
  logic signed [ARM_W-1:0] sum_c_i;
  logic signed [ARM_W-1:0] sum_c_q;
  logic signed [ARM_W-1:0] sum_d_i;
  logic signed [ARM_W-1:0] sum_d_q;
  logic signed [ARM_W-1:0] chip_i;
  logic signed [ARM_W-1:0] chip_q;
  logic signed [ARM_W-1:0] alt_i;
  logic signed [ARM_W-1:0] alt_q;
  assign chip_i = ARM_W'(z_i);
  assign chip_q = ARM_W'(z_q);
  assign alt_i  = z_side.chip_odd ? -chip_i : chip_i;
  assign alt_q  = z_side.chip_odd ? -chip_q : chip_q;

  logic symbol_flip;
  logic symbol_data_flip;
  logic closed;
  side_t closed_side;

  logic scaled_valid;
  side_t scaled_side;
  logic signed [SYMBOL_W-1:0] scaled_c_i;
  logic signed [SYMBOL_W-1:0] scaled_c_q;
  logic signed [SYMBOL_W-1:0] scaled_d_i;
  logic signed [SYMBOL_W-1:0] scaled_d_q;

  // Half turn, then the data arm turned by -90 degrees
  logic signed [SYMBOL_W-1:0] turned_d_i;
  logic signed [SYMBOL_W-1:0] turned_d_q;
  logic data_negate;
  assign data_negate = scaled_side.flip ^ scaled_side.data_flip;
  assign turned_d_i  = data_negate ? negate(scaled_d_i) : scaled_d_i;
  assign turned_d_q  = data_negate ? negate(scaled_d_q) : scaled_d_q;

  logic signed [CHECK_W-1:0] check_sum;
  logic signed [CHECK_W-1:0] check_next;
  assign check_next = check_sum + CHECK_W'(scaled_c_i);

  assign busy = closed || scaled_valid || arm_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_c_i <= '0;
      sum_c_q <= '0;
      sum_d_i <= '0;
      sum_d_q <= '0;
      symbol_flip <= 1'b0;
      symbol_data_flip <= 1'b0;
      closed <= 1'b0;
      closed_side <= '0;
      scaled_valid <= 1'b0;
      scaled_side <= '0;
      scaled_c_i <= '0;
      scaled_c_q <= '0;
      scaled_d_i <= '0;
      scaled_d_q <= '0;
      arm_valid <= 1'b0;
      carrier_i <= '0;
      carrier_q <= '0;
      out_i <= '0;
      out_q <= '0;
      arm_side <= '0;
      check_sum <= '0;
      checked <= 1'b0;
      half_turn <= 1'b0;
    end else begin
      // Sums over the symbol, the flag of its first chip kept
      closed <= z_valid && z_side.chip_last && !start;
      if (z_valid) begin
        if (z_side.chip_first) begin
          sum_c_i <= chip_i;
          sum_c_q <= chip_q;
          sum_d_i <= alt_i;
          sum_d_q <= alt_q;
          symbol_flip <= z_side.flip;
          symbol_data_flip <= z_side.data_flip;
        end else begin
          sum_c_i <= sum_c_i + chip_i;
          sum_c_q <= sum_c_q + chip_q;
          sum_d_i <= sum_d_i + alt_i;
          sum_d_q <= sum_d_q + alt_q;
        end
        closed_side <= z_side;
        closed_side.flip <= z_side.chip_first ? z_side.flip : symbol_flip;
        closed_side.data_flip <= z_side.chip_first ? z_side.data_flip : symbol_data_flip;
        closed_side.known <= 1'b0;
        closed_side.tag <= '0;
      end

      // Scaling
      scaled_valid <= closed && !start;
      scaled_side  <= closed_side;
      scaled_c_i   <= scale_arm(sum_c_i, scale);
      scaled_c_q   <= scale_arm(sum_c_q, scale);
      scaled_d_i   <= scale_arm(sum_d_i, scale);
      scaled_d_q   <= scale_arm(sum_d_q, scale);

      arm_valid    <= scaled_valid && !start;
      arm_side     <= scaled_side;
      carrier_i    <= scaled_side.flip ? negate(scaled_c_i) : scaled_c_i;
      carrier_q    <= scaled_side.flip ? negate(scaled_c_q) : scaled_c_q;
      out_i        <= turned_d_q;
      out_q        <= negate(turned_d_i);

      // Carrier check
      if (scaled_valid && scaled_side.check) begin
        check_sum <= check_next;
        if (scaled_side.check_last) begin
          checked   <= 1'b1;
          half_turn <= check_next[CHECK_W-1];
        end
      end
      if (start) begin
        check_sum <= '0;
        checked   <= 1'b0;
        half_turn <= 1'b0;
      end
    end
  end

endmodule
