// Sequential float unit for the SNR estimates and the LLR gain. It runs one
// operation at a time on nonnegative floats with 18-bit mantissas. Square
// root and reciprocal take one result bit per clock, and every other result
// goes through a shared normalizer. Products and differences take two clocks,
// the partial products or the aligned operand first and then their sum or
// difference. A negative difference returns zero and the reciprocal of zero
// returns the largest value, so the callers need no special cases. A sum
// swaps its operands first when b is the larger, so that the smaller one is
// the one shifted.
module bdg_dmp_fpu
  import bdg_dmp_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  bdg_fop_e           op,
    input  bdg_float_t         a,
    input  bdg_float_t         b,
    input  logic        [63:0] int_in,
    input  logic signed [ 7:0] xoff,
    output logic               busy,
    output logic               done,
    output bdg_float_t         result,
    output logic        [15:0] fix_out
);

  localparam int RAW_W = 64;
  localparam int EBASE_W = 14;
  localparam int SQRT_STEPS = 20;
  localparam int RECIP_STEPS = 22;
  localparam logic signed [EBASE_W-1:0] EXP_MAX = 14'sd2000;
  localparam logic signed [EBASE_W-1:0] EXP_MIN = -14'sd2000;

  typedef enum logic [2:0] {
    IDLE,
    RAW,
    ALIGN,
    ITERATE,
    NORMALIZE,
    FINISH
  } state_e;

  state_e state;
  bdg_fop_e op_q;
  bdg_float_t a_q;
  bdg_float_t b_q;
  logic [63:0] int_q;
  logic signed [7:0] xoff_q;

  logic [RAW_W-1:0] raw;
  logic signed [EBASE_W-1:0] ebase;
  logic [4:0] step;

  // Iteration registers
  logic [39:0] radicand;
  logic [23:0] root;
  logic [23:0] remainder;
  logic [21:0] quotient;
  logic [18:0] recip_rem;

  // Raw operand forms
  localparam int HALF_W = MANT_W / 2;
  localparam int SUB_W = MANT_W + 24;
  logic [MANT_W+HALF_W-1:0] product_high;
  logic [MANT_W+HALF_W-1:0] product_low;
  logic [SUB_W-1:0] aligned_b;
  logic sub_invalid;
  logic add_swapped;
  logic signed [EBASE_W-1:0] exp_diff;
  logic [SUB_W-1:0] sub_a;
  logic [SUB_W-1:0] sub_b;
  logic [SUB_W:0] difference;
  logic signed [EBASE_W-1:0] a_exp_wide;
  logic signed [EBASE_W-1:0] b_exp_wide;

  assign a_exp_wide = EBASE_W'(a_q.exp);
  assign b_exp_wide = EBASE_W'(b_q.exp);
  assign exp_diff = a_exp_wide - b_exp_wide;
  assign sub_a = {a_q.mant, 24'd0};
  assign sub_b = (exp_diff > 14'sd40) ? '0 : ({b_q.mant, 24'd0} >> 6'(exp_diff));
  assign difference = (SUB_W + 1)'(sub_a) - (SUB_W + 1)'(aligned_b);

  // Zero has exponent 0, so it must never be the operand that sets the scale
  logic add_swap;
  logic [SUB_W:0] sum;
  assign add_swap = !add_swapped && ((a_q.mant == '0) || (b_q.mant != '0 && exp_diff < 0));
  assign sum = (SUB_W + 1)'(sub_a) + (SUB_W + 1)'(aligned_b);

  // Restoring square root step
  logic [25:0] sqrt_trial;
  logic [25:0] sqrt_rem_shift;
  assign sqrt_rem_shift = {remainder, radicand[39:38]};
  assign sqrt_trial = {root[23:0], 2'b01};

  // Restoring reciprocal step
  logic [19:0] recip_shift;
  assign recip_shift = {recip_rem, 1'b0};

  // Normalizer
  logic [5:0] msb;
  logic raw_zero;
  always_comb begin
    msb = '0;
    for (int i = 0; i < RAW_W; i++) begin
      if (raw[i]) msb = 6'(i);
    end
  end
  assign raw_zero = (raw == '0);

  logic signed [EBASE_W-1:0] norm_exp;
  logic [MANT_W-1:0] norm_mant;
  always_comb begin
    norm_exp = ebase + EBASE_W'(msb) - 14'sd17 + EBASE_W'(xoff_q);
    if (msb >= 6'd17) norm_mant = MANT_W'(raw >> (msb - 6'd17));
    else norm_mant = MANT_W'(raw << (6'd17 - msb));
    if (norm_exp > EXP_MAX) norm_exp = EXP_MAX;
    if (norm_exp < EXP_MIN) norm_exp = EXP_MIN;
  end

  // Fixed-point conversion
  logic signed [EBASE_W-1:0] fix_shift;
  logic [15:0] fix_value;
  always_comb begin
    fix_shift = a_exp_wide + EBASE_W'(xoff_q);
    fix_value = '0;
    if (a_q.mant == '0) fix_value = '0;
    else if (fix_shift >= -14'sd1) fix_value = 16'hFFFF;
    else if (fix_shift >= -14'sd18) fix_value = 16'(a_q.mant >> 5'(-fix_shift));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      done <= 1'b0;
      result <= '0;
      fix_out <= '0;
      op_q <= FOP_FLT;
      a_q <= '0;
      b_q <= '0;
      int_q <= '0;
      xoff_q <= '0;
      raw <= '0;
      ebase <= '0;
      product_high <= '0;
      product_low <= '0;
      aligned_b <= '0;
      sub_invalid <= 1'b0;
      add_swapped <= 1'b0;
      step <= '0;
      radicand <= '0;
      root <= '0;
      remainder <= '0;
      quotient <= '0;
      recip_rem <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        IDLE: begin
          if (start) begin
            op_q <= op;
            a_q <= a;
            b_q <= b;
            int_q <= int_in;
            xoff_q <= xoff;
            add_swapped <= 1'b0;
            state <= RAW;
          end
        end

        RAW: begin
          state <= NORMALIZE;
          case (op_q)
            FOP_FLT: begin
              raw   <= int_q;
              ebase <= '0;
            end
            FOP_MUL: begin
              product_high <= a_q.mant * b_q.mant[MANT_W-1:HALF_W];
              product_low <= a_q.mant * b_q.mant[HALF_W-1:0];
              ebase <= a_exp_wide + b_exp_wide;
              state <= ALIGN;
            end
            FOP_SUB: begin
              aligned_b <= sub_b;
              sub_invalid <= (a_q.mant == '0) || (exp_diff < 0);
              ebase <= a_exp_wide - 14'sd24;
              state <= ALIGN;
            end
            FOP_ADD: begin
              if (add_swap) begin
                a_q <= b_q;
                b_q <= a_q;
                add_swapped <= 1'b1;
                state <= RAW;
              end else begin
                aligned_b <= sub_b;
                ebase <= a_exp_wide - 14'sd24;
                state <= ALIGN;
              end
            end
            FOP_SQRT: begin
              // Even exponent so the root's exponent is exact
              if (a_q.exp[0]) begin
                radicand <= 40'(a_q.mant) << 21;
                ebase <= (a_exp_wide - 14'sd21) >>> 1;
              end else begin
                radicand <= 40'(a_q.mant) << 20;
                ebase <= (a_exp_wide - 14'sd20) >>> 1;
              end
              root <= '0;
              remainder <= '0;
              step <= '0;
              state <= ITERATE;
            end
            FOP_RECIP: begin
              // 2^38 / mant, one quotient bit per clock from bit 21 down
              recip_rem <= 19'h10000;
              quotient <= '0;
              ebase <= -14'sd38 - a_exp_wide;
              step <= '0;
              state <= ITERATE;
            end
            FOP_FIX: begin
              fix_out <= fix_value;
              state   <= FINISH;
            end
            default: state <= FINISH;
          endcase
        end

        // A difference that is zero or negative gives zero
        ALIGN: begin
          state <= NORMALIZE;
          if (op_q == FOP_MUL) begin
            raw <= RAW_W'((2 * MANT_W)'(product_high) << HALF_W) + RAW_W'(product_low);
          end else if (op_q == FOP_ADD) begin
            raw <= RAW_W'(sum);
          end else if (sub_invalid || difference[SUB_W]) begin
            raw <= '0;
          end else begin
            raw <= RAW_W'(difference[SUB_W-1:0]);
          end
        end

        ITERATE: begin
          step <= step + 5'd1;
          if (op_q == FOP_SQRT) begin
            radicand <= {radicand[37:0], 2'b00};
            if (sqrt_rem_shift >= sqrt_trial) begin
              remainder <= 24'(sqrt_rem_shift - sqrt_trial);
              root <= {root[22:0], 1'b1};
            end else begin
              remainder <= 24'(sqrt_rem_shift);
              root <= {root[22:0], 1'b0};
            end
            if (step == 5'(SQRT_STEPS - 1)) begin
              state <= NORMALIZE;
            end
          end else begin
            if (a_q.mant == '0) begin
              raw   <= RAW_W'({MANT_W{1'b1}});
              ebase <= EXP_MAX;
              state <= NORMALIZE;
            end else begin
              if (recip_shift >= 20'(a_q.mant)) begin
                recip_rem <= 19'(recip_shift - 20'(a_q.mant));
                quotient  <= {quotient[20:0], 1'b1};
              end else begin
                recip_rem <= 19'(recip_shift);
                quotient  <= {quotient[20:0], 1'b0};
              end
              if (step == 5'(RECIP_STEPS - 1)) begin
                state <= NORMALIZE;
              end
            end
          end
        end

        NORMALIZE: begin
          // The iterative ops land their result in raw first
          if (op_q == FOP_SQRT && step == 5'(SQRT_STEPS)) begin
            raw  <= RAW_W'(root);
            step <= '0;
          end else if (op_q == FOP_RECIP && step == 5'(RECIP_STEPS)) begin
            raw  <= RAW_W'(quotient);
            step <= '0;
          end else begin
            if (raw_zero) result <= '0;
            else begin
              result.mant <= norm_mant;
              result.exp  <= EXP_W'(norm_exp);
            end
            state <= FINISH;
          end
        end

        FINISH: begin
          done  <= 1'b1;
          state <= IDLE;
        end

        default: state <= IDLE;
      endcase
    end
  end

  assign busy = (state != IDLE);

endmodule
