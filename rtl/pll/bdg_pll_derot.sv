// Carrier derotator: quarter-wave table lookup, four products, then rounding
// and saturation, one stage each. The pipeline never stalls, so the caller
// only accepts a symbol when the output has room.
module bdg_pll_derot
  import bdg_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic        [         9:0] phase,
    input  bdg_symbol_t                in_symbol,
    output logic                       out_valid,
    output logic signed [SYMBOL_W-1:0] out_i,
    output logic signed [SYMBOL_W-1:0] out_q
);

  localparam int TRIG_W = 16;
  localparam int PRODUCT_W = SYMBOL_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int FRACTION = 14;

  // Table lookup
  logic [ 1:0] quadrant;
  logic [ 7:0] offset;
  logic [14:0] sine_near;
  logic [14:0] sine_far;
  assign quadrant = phase[9:8];
  assign offset   = phase[7:0];

  bdg_pll_sine u_sine_near (
      .index(9'(offset)),
      .value(sine_near)
  );

  bdg_pll_sine u_sine_far (
      .index(9'd256 - 9'(offset)),
      .value(sine_far)
  );

  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_value;
  always_comb begin
    case (quadrant)
      2'd0: begin
        cos_value = TRIG_W'(sine_far);
        sin_value = TRIG_W'(sine_near);
      end
      2'd1: begin
        cos_value = -TRIG_W'(sine_near);
        sin_value = TRIG_W'(sine_far);
      end
      2'd2: begin
        cos_value = -TRIG_W'(sine_far);
        sin_value = -TRIG_W'(sine_near);
      end
      default: begin
        cos_value = TRIG_W'(sine_near);
        sin_value = -TRIG_W'(sine_far);
      end
    endcase
  end

  logic s1_valid;
  logic signed [TRIG_W-1:0] s1_cos;
  logic signed [TRIG_W-1:0] s1_sin;
  logic signed [SYMBOL_W-1:0] s1_i;
  logic signed [SYMBOL_W-1:0] s1_q;

  logic s2_valid;
  logic signed [PRODUCT_W-1:0] s2_ic;
  logic signed [PRODUCT_W-1:0] s2_qs;
  logic signed [PRODUCT_W-1:0] s2_qc;
  logic signed [PRODUCT_W-1:0] s2_is;

  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;
  assign sum_i = (SUM_W'(s2_ic) + SUM_W'(s2_qs) + (SUM_W'(1) <<< (FRACTION - 1))) >>> FRACTION;
  assign sum_q = (SUM_W'(s2_qc) - SUM_W'(s2_is) + (SUM_W'(1) <<< (FRACTION - 1))) >>> FRACTION;

  function automatic logic signed [SYMBOL_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(32767)) return 16'sd32767;
    if (value < -SUM_W'(32768)) return -16'sd32768;
    return SYMBOL_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_cos <= '0;
      s1_sin <= '0;
      s1_i <= '0;
      s1_q <= '0;
      s2_valid <= 1'b0;
      s2_ic <= '0;
      s2_qs <= '0;
      s2_qc <= '0;
      s2_is <= '0;
      out_valid <= 1'b0;
      out_i <= '0;
      out_q <= '0;
    end else begin
      s1_valid <= in_valid;
      s1_cos <= cos_value;
      s1_sin <= sin_value;
      s1_i <= in_symbol.i;
      s1_q <= in_symbol.q;

      s2_valid <= s1_valid;
      s2_ic <= s1_i * s1_cos;
      s2_qs <= s1_q * s1_sin;
      s2_qc <= s1_q * s1_cos;
      s2_is <= s1_i * s1_sin;

      out_valid <= s2_valid;
      out_i <= saturate(sum_i);
      out_q <= saturate(sum_q);
    end
  end

endmodule
