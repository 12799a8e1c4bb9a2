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

  // Pipeline: index, coefficient, then from the input point nibble
  // products, half products, products, sums and rounding. The position runs
  // two points ahead, so the coefficient is ready when its point arrives and
  // the 18 x 16 product is spread over three clocks. Each product has its own
  // copy of the coefficient to keep the fan-out of the coefficient low.
  localparam int PRODUCTS = 4;
  localparam int NIBBLE_W = 4;
  localparam int NIBBLES = COEF_W / NIBBLE_W;
  localparam int NIBBLE_PROD_W = RAIL_W + NIBBLE_W;
  localparam int HALF_PROD_W = RAIL_W + 2 * NIBBLE_W;

  // Products: a.i wr, a.q wi, a.i wi, a.q wr
  logic        [   TABLE_LOG2-1:0] index_q;
  logic signed [       COEF_W-1:0] coef         [PRODUCTS];
  logic signed [       RAIL_W-1:0] operand      [PRODUCTS];
  logic signed [NIBBLE_PROD_W-1:0] nibble_prod  [PRODUCTS] [NIBBLES];
  logic signed [  HALF_PROD_W-1:0] half_prod    [PRODUCTS] [      2];
  logic signed [       PROD_W-1:0] prod         [PRODUCTS];
  logic signed [         PROD_W:0] sum_re;
  logic signed [         PROD_W:0] sum_im;
  logic signed [         PROD_W:0] shifted_re;
  logic signed [         PROD_W:0] shifted_im;

  logic        [              7:0] table_offset;
  logic        [              8:0] near;
  logic        [              8:0] far;
  logic        [       COEF_W-1:0] cos_near;
  logic        [       COEF_W-1:0] cos_far;
  logic        [       COEF_W-1:0] cosine;
  logic        [       COEF_W-1:0] minus_sine;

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

  assign operand[0] = $signed(din[RAIL_W-1:0]);
  assign operand[1] = $signed(din[2*RAIL_W-1:RAIL_W]);
  assign operand[2] = $signed(din[RAIL_W-1:0]);
  assign operand[3] = $signed(din[2*RAIL_W-1:RAIL_W]);
  assign shifted_re = sum_re >>> FRAC_BITS;
  assign shifted_im = sum_im >>> FRAC_BITS;

  always_ff @(posedge clk) begin
    if (en) begin
      index_q <= table_index;
      coef[0] <= $signed(cosine);
      coef[1] <= $signed(minus_sine);
      coef[2] <= $signed(minus_sine);
      coef[3] <= $signed(cosine);
    end
  end

  // The top nibble of the coefficient is signed, the others are not
  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    always_ff @(posedge clk) begin
      if (en) begin
        for (int n = 0; n < NIBBLES; n++) begin
          if (n == NIBBLES - 1) begin
            nibble_prod[p][n] <= operand[p] * $signed(coef[p][n*NIBBLE_W+:NIBBLE_W]);
          end else begin
            nibble_prod[p][n] <= operand[p] * $signed({1'b0, coef[p][n*NIBBLE_W+:NIBBLE_W]});
          end
        end
        for (int h = 0; h < 2; h++) begin
          half_prod[p][h] <= HALF_PROD_W'(nibble_prod[p][2*h])
              + (HALF_PROD_W'(nibble_prod[p][2*h+1]) <<< NIBBLE_W);
        end
        prod[p] <= PROD_W'(half_prod[p][0]) + (PROD_W'(half_prod[p][1]) <<< (2 * NIBBLE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      sum_re <= (PROD_W + 1)'(prod[0]) - (PROD_W + 1)'(prod[1]) + ROUND;
      sum_im <= (PROD_W + 1)'(prod[2]) + (PROD_W + 1)'(prod[3]) + ROUND;
      dout   <= {saturate(shifted_im), saturate(shifted_re)};
    end
  end

endmodule
