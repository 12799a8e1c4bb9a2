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

  // Pipeline: index, coefficient digits, then from the input point nibble
  // products, half products, products, sums and rounding. The position runs
  // two points ahead, so the digits are ready when their point arrives and
  // the 18 x 16 product is spread over three clocks. The coefficient is held
  // as eight radix-4 digits (-2 to 2), each a choice of 0, x or 2x and an
  // inversion, so no clock holds more than one short add.
  localparam int PRODUCTS = 4;
  localparam int DIGITS = COEF_W / 2;
  localparam int NIBBLES = DIGITS / 2;
  localparam int ROW_W = RAIL_W + 1;
  localparam int NIBBLE_PROD_W = RAIL_W + 4;
  localparam int HALF_PROD_W = RAIL_W + 8;
  localparam int ROUND_ZEROS_W = PROD_W - FRAC_BITS - 1;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [DIGITS-1:0] digits_t;

  // Products: a.i wr, a.q (-wi), a.i wi, a.q wr
  logic        [   TABLE_LOG2-1:0] index_q;
  digits_t                         digits       [PRODUCTS];
  logic signed [       RAIL_W-1:0] operand      [PRODUCTS];
  logic signed [NIBBLE_PROD_W-1:0] nibble_prod  [PRODUCTS] [NIBBLES];
  logic signed [  HALF_PROD_W-1:0] half_prod    [PRODUCTS] [      2];
  logic signed [       PROD_W-1:0] prod         [PRODUCTS];
  logic        [      NIBBLES-1:0] carry_nibble [PRODUCTS];
  logic        [              1:0] carry_half   [PRODUCTS];
  logic        [     PRODUCTS-1:0] carry_prod;
  logic signed [         PROD_W:0] round_re;
  logic signed [         PROD_W:0] round_im;
  logic signed [         PROD_W:0] sum_re;
  logic signed [         PROD_W:0] sum_im;
  logic signed [         PROD_W:0] shifted_re;
  logic signed [         PROD_W:0] shifted_im;

  logic        [              7:0] table_offset;
  logic        [              8:0] near;
  logic        [              8:0] far;
  digits_t                         near_digits;
  digits_t                         far_digits;
  logic        [     PRODUCTS-1:0] use_far;
  logic        [     PRODUCTS-1:0] negate;

  // Radix-4 digits of a table entry, the lowest first
  function automatic digits_t recode(input logic [COEF_W-1:0] value);
    digits_t            result;
    logic    [COEF_W:0] bits;
    bits = {value, 1'b0};
    for (int k = 0; k < DIGITS; k++) begin
      result[k].one = bits[2*k+1] ^ bits[2*k];
      result[k].two = (bits[2*k+2] && !bits[2*k+1] && !bits[2*k])
          || (!bits[2*k+2] && bits[2*k+1] && bits[2*k]);
      result[k].neg = bits[2*k+2];
    end
    return result;
  endfunction

  // Negation only turns the sign of every digit
  function automatic digits_t choose(input digits_t near_value, input digits_t far_value,
                                     input logic far_side, input logic minus);
    digits_t result;
    result = far_side ? far_value : near_value;
    for (int k = 0; k < DIGITS; k++) begin
      result[k].neg = result[k].neg ^ minus;
    end
    return result;
  endfunction

  // One row d x, inverted for a negative digit. The missing +1 of that
  // inversion is added in a free low bit of a later sum.
  function automatic logic signed [ROW_W-1:0] row(input logic signed [RAIL_W-1:0] value,
                                                  input digit_t digit);
    logic signed [ROW_W-1:0] magnitude;
    if (digit.one) begin
      magnitude = ROW_W'(value);
    end else if (digit.two) begin
      magnitude = ROW_W'(value) <<< 1;
    end else begin
      magnitude = '0;
    end
    return digit.neg ? ~magnitude : magnitude;
  endfunction

  function automatic logic [RAIL_W-1:0] saturate(input logic signed [PROD_W:0] value);
    if (value > RAIL_MAX) begin
      return RAIL_MAX[RAIL_W-1:0];
    end else if (value < RAIL_MIN) begin
      return RAIL_MIN[RAIL_W-1:0];
    end
    return value[RAIL_W-1:0];
  endfunction

  // Coefficient digits
  // The coefficient is (cos, -sin), and every table entry is at most 2^14.
  // Quadrant 1 has (-c[256 - r], -c[r]) and quadrant 2 (-c[r], c[256 - r]).
  assign table_offset = index_q[7:0];
  assign near = {1'b0, table_offset};
  assign far = 9'd256 - near;
  assign near_digits = recode(quarter_cos(near));
  assign far_digits = recode(quarter_cos(far));

  always_comb begin
    case (index_q[9:8])
      2'd1: begin
        use_far = 4'b1001;
        negate  = 4'b1101;
      end
      2'd2: begin
        use_far = 4'b0110;
        negate  = 4'b1011;
      end
      default: begin
        use_far = 4'b0110;
        negate  = 4'b0100;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (en) begin
      index_q <= table_index;
      for (int p = 0; p < PRODUCTS; p++) begin
        digits[p] <= choose(near_digits, far_digits, use_far[p], negate[p]);
      end
    end
  end

  // Products
  assign operand[0] = $signed(din[RAIL_W-1:0]);
  assign operand[1] = $signed(din[2*RAIL_W-1:RAIL_W]);
  assign operand[2] = $signed(din[RAIL_W-1:0]);
  assign operand[3] = $signed(din[2*RAIL_W-1:RAIL_W]);

  // The +1 of a negative digit k sits at bit 2k of the product. Each sum
  // below takes the one that falls into the free low bits of its shifted
  // word and hands the other on, and the last (digit 7, bit 14) is added
  // with the rounding constant.
  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    always_ff @(posedge clk) begin
      if (en) begin
        for (int n = 0; n < NIBBLES; n++) begin
          nibble_prod[p][n] <= NIBBLE_PROD_W'(row(
              operand[p], digits[p][2*n]
          )) + ((NIBBLE_PROD_W'(row(
              operand[p], digits[p][2*n+1]
          )) <<< 2) | NIBBLE_PROD_W'(digits[p][2*n].neg));
          carry_nibble[p][n] <= digits[p][2*n+1].neg;
        end
        for (int h = 0; h < 2; h++) begin
          half_prod[p][h] <= HALF_PROD_W'(nibble_prod[p][2*h])
              + ((HALF_PROD_W'(nibble_prod[p][2*h+1]) <<< 4)
              | (HALF_PROD_W'(carry_nibble[p][2*h]) << 2));
          carry_half[p][h] <= carry_nibble[p][2*h+1];
        end
        prod[p] <= PROD_W'(half_prod[p][0]) + ((PROD_W'(half_prod[p][1]) <<< 8)
            | (PROD_W'(carry_half[p][0]) << 6));
        carry_prod[p] <= carry_half[p][1];
      end
    end
  end

  // Sums and rounding
  assign round_re = {
    ROUND_ZEROS_W'(0),
    carry_prod[0] && carry_prod[1],
    carry_prod[0] ^ carry_prod[1],
    1'b1,
    (FRAC_BITS - 1)'(0)
  };
  assign round_im = {
    ROUND_ZEROS_W'(0),
    carry_prod[2] && carry_prod[3],
    carry_prod[2] ^ carry_prod[3],
    1'b1,
    (FRAC_BITS - 1)'(0)
  };
  assign shifted_re = sum_re >>> FRAC_BITS;
  assign shifted_im = sum_im >>> FRAC_BITS;

  always_ff @(posedge clk) begin
    if (en) begin
      sum_re <= (PROD_W + 1)'(prod[0]) + (PROD_W + 1)'(prod[1]) + round_re;
      sum_im <= (PROD_W + 1)'(prod[2]) + (PROD_W + 1)'(prod[3]) + round_im;
      dout   <= {saturate(shifted_im), saturate(shifted_re)};
    end
  end

endmodule
