// Twiddle multiplier after the second butterfly of a radix-2^2 pair. The
// block size is M = N >> (STAGE - 1) and the factor for position p is
// W_M^(n3 x bitrev2(q)) with q the quarter of p and n3 its offset in it.
// Past the run-time size the factor is exactly one.
module bdg_acq_twiddle
  import bdg_acq_tables_pkg::*;
#(
    parameter int STAGE = 1,
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W = 18
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                en,
    input  logic                start,
    input  logic [MAX_LOG2-1:0] start_pos,
    input  logic [         3:0] fft_log2,
    input  logic [2*RAIL_W-1:0] din,
    output logic [2*RAIL_W-1:0] dout
);

  localparam int TABLE_LOG2 = 10;
  localparam int COEF_W = 16;
  localparam int PROD_W = RAIL_W + COEF_W;
  localparam int FRAC_BITS = 14;
  localparam logic signed [PROD_W:0] ROUND = (PROD_W + 1)'(1 << (FRAC_BITS - 1));
  localparam logic signed [PROD_W:0] RAIL_MAX = (PROD_W + 1)'((1 << (RAIL_W - 1)) - 1);
  localparam logic signed [PROD_W:0] RAIL_MIN = -(PROD_W + 1)'(1 << (RAIL_W - 1));

  logic [  MAX_LOG2-1:0] pos;
  logic                  active;
  logic [           3:0] quarter_bit;
  logic [           3:0] index_shift;
  // Only the quarter bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  MAX_LOG2-1:0] pos_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  MAX_LOG2-1:0] offset_mask;
  logic [  MAX_LOG2-1:0] offset;
  logic [           1:0] quarter;
  logic [  MAX_LOG2+1:0] exponent;
  logic [TABLE_LOG2-1:0] table_index;

  // Position of the sample at the input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos <= '0;
    end else if (start) begin
      pos <= start_pos;
    end else if (en) begin
      pos <= pos + 1'b1;
    end
  end

  // Exponent in units of W_1024
  assign active = 4'(STAGE) + 4'd2 <= fft_log2;
  assign quarter_bit = fft_log2 - 4'(STAGE) - 4'd1;
  assign index_shift = 4'(TABLE_LOG2 - 1 + STAGE) - fft_log2;
  assign pos_shifted = pos >> quarter_bit;
  assign quarter = pos_shifted[1:0];
  assign offset_mask = ~({MAX_LOG2{1'b1}} << quarter_bit);
  assign offset = pos & offset_mask;
  always_comb begin
    case (quarter)
      2'd1: exponent = (MAX_LOG2 + 2)'({offset, 1'b0});
      2'd2: exponent = (MAX_LOG2 + 2)'(offset);
      2'd3: exponent = (MAX_LOG2 + 2)'(offset) + (MAX_LOG2 + 2)'({offset, 1'b0});
      default: exponent = '0;
    endcase
  end
  assign table_index = active ? TABLE_LOG2'(exponent << index_shift) : '0;

  // Pipeline: index, coefficient, products, sums, rounding
  logic        [TABLE_LOG2-1:0] index_q;
  logic        [  2*RAIL_W-1:0] data_1;
  logic signed [    COEF_W-1:0] coef_re;
  logic signed [    COEF_W-1:0] coef_im;
  logic signed [    PROD_W-1:0] prod_rr;
  logic signed [    PROD_W-1:0] prod_ii;
  logic signed [    PROD_W-1:0] prod_ri;
  logic signed [    PROD_W-1:0] prod_ir;
  logic signed [      PROD_W:0] sum_re;
  logic signed [      PROD_W:0] sum_im;
  logic signed [      PROD_W:0] shifted_re;
  logic signed [      PROD_W:0] shifted_im;

  logic        [           7:0] table_offset;
  logic        [           8:0] near;
  logic        [           8:0] far;
  logic        [    COEF_W-1:0] cos_near;
  logic        [    COEF_W-1:0] cos_far;
  logic        [    COEF_W-1:0] cosine;
  logic        [    COEF_W-1:0] minus_sine;

  assign table_offset = index_q[7:0];
  assign near = {1'b0, table_offset};
  assign far = 9'd256 - near;
  assign cos_near = quarter_cos(near);
  assign cos_far = quarter_cos(far);
  // The coefficient is (cos, -sin), and every table entry is at most 2^14
  always_comb begin
    case (index_q[9:8])
      2'd1: begin
        cosine     = -cos_far;
        minus_sine = -cos_near;
      end
      2'd2: begin
        cosine     = -cos_near;
        minus_sine = cos_far;
      end
      default: begin
        cosine     = cos_near;
        minus_sine = -cos_far;
      end
    endcase
  end

  function automatic logic [RAIL_W-1:0] saturate(input logic signed [PROD_W:0] value);
    if (value > RAIL_MAX) begin
      return RAIL_MAX[RAIL_W-1:0];
    end else if (value < RAIL_MIN) begin
      return RAIL_MIN[RAIL_W-1:0];
    end
    return value[RAIL_W-1:0];
  endfunction

  logic signed [  RAIL_W-1:0] a_re;
  logic signed [  RAIL_W-1:0] a_im;
  logic        [2*RAIL_W-1:0] data_0;

  assign a_re = $signed(data_1[RAIL_W-1:0]);
  assign a_im = $signed(data_1[2*RAIL_W-1:RAIL_W]);
  assign shifted_re = sum_re >>> FRAC_BITS;
  assign shifted_im = sum_im >>> FRAC_BITS;

  always_ff @(posedge clk) begin
    if (en) begin
      index_q <= table_index;
      data_0  <= din;
      coef_re <= $signed(cosine);
      coef_im <= $signed(minus_sine);
      data_1  <= data_0;
      prod_rr <= a_re * coef_re;
      prod_ii <= a_im * coef_im;
      prod_ri <= a_re * coef_im;
      prod_ir <= a_im * coef_re;
      sum_re  <= (PROD_W + 1)'(prod_rr) - (PROD_W + 1)'(prod_ii) + ROUND;
      sum_im  <= (PROD_W + 1)'(prod_ri) + (PROD_W + 1)'(prod_ir) + ROUND;
      dout    <= {saturate(shifted_im), saturate(shifted_re)};
    end
  end

endmodule
