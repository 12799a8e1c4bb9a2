// Carrier derotator: quarter-wave table lookup, four products built from
// byte-wide partial products over two stages, then rounding and saturation.
// The pipeline never stalls, so the caller only accepts a symbol when the
// output has room.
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
  localparam int PARTIAL_W = SYMBOL_W + 9;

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

  // Table values split into a signed high byte and an unsigned low byte
  function automatic logic signed [8:0] low_byte(logic [7:0] value);
    return $signed({1'b0, value});
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] join_bytes(logic signed [PARTIAL_W-1:0] high,
                                                             logic signed [PARTIAL_W-1:0] low);
    return (PRODUCT_W'(high) <<< 8) + PRODUCT_W'(low);
  endfunction

  logic s2_valid;
  logic signed [PARTIAL_W-1:0] s2_ic_high;
  logic signed [PARTIAL_W-1:0] s2_ic_low;
  logic signed [PARTIAL_W-1:0] s2_qs_high;
  logic signed [PARTIAL_W-1:0] s2_qs_low;
  logic signed [PARTIAL_W-1:0] s2_qc_high;
  logic signed [PARTIAL_W-1:0] s2_qc_low;
  logic signed [PARTIAL_W-1:0] s2_is_high;
  logic signed [PARTIAL_W-1:0] s2_is_low;

  logic s3_valid;
  logic signed [PRODUCT_W-1:0] s3_ic;
  logic signed [PRODUCT_W-1:0] s3_qs;
  logic signed [PRODUCT_W-1:0] s3_qc;
  logic signed [PRODUCT_W-1:0] s3_is;

  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;
  assign sum_i = (SUM_W'(s3_ic) + SUM_W'(s3_qs) + (SUM_W'(1) <<< (FRACTION - 1))) >>> FRACTION;
  assign sum_q = (SUM_W'(s3_qc) - SUM_W'(s3_is) + (SUM_W'(1) <<< (FRACTION - 1))) >>> FRACTION;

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
      s2_ic_high <= '0;
      s2_ic_low <= '0;
      s2_qs_high <= '0;
      s2_qs_low <= '0;
      s2_qc_high <= '0;
      s2_qc_low <= '0;
      s2_is_high <= '0;
      s2_is_low <= '0;
      s3_valid <= 1'b0;
      s3_ic <= '0;
      s3_qs <= '0;
      s3_qc <= '0;
      s3_is <= '0;
      out_valid <= 1'b0;
      out_i <= '0;
      out_q <= '0;
    end else begin
      s1_valid <= in_valid;
      s1_cos <= cos_value;
      s1_sin <= sin_value;
      s1_i <= in_symbol.i;
      s1_q <= in_symbol.q;

      // Partial products
      s2_valid <= s1_valid;
      s2_ic_high <= s1_i * $signed(s1_cos[TRIG_W-1:8]);
      s2_ic_low <= s1_i * low_byte(s1_cos[7:0]);
      s2_qs_high <= s1_q * $signed(s1_sin[TRIG_W-1:8]);
      s2_qs_low <= s1_q * low_byte(s1_sin[7:0]);
      s2_qc_high <= s1_q * $signed(s1_cos[TRIG_W-1:8]);
      s2_qc_low <= s1_q * low_byte(s1_cos[7:0]);
      s2_is_high <= s1_i * $signed(s1_sin[TRIG_W-1:8]);
      s2_is_low <= s1_i * low_byte(s1_sin[7:0]);

      // Products
      s3_valid <= s2_valid;
      s3_ic <= join_bytes(s2_ic_high, s2_ic_low);
      s3_qs <= join_bytes(s2_qs_high, s2_qs_low);
      s3_qc <= join_bytes(s2_qc_high, s2_qc_low);
      s3_is <= join_bytes(s2_is_high, s2_is_low);

      out_valid <= s3_valid;
      out_i <= saturate(sum_i);
      out_q <= saturate(sum_q);
    end
  end

endmodule
