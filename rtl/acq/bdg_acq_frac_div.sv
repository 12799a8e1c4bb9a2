// Sequential divider for quotients known to fit in Q_W bits, that is with
// dividend >> Q_W below the divisor. It skips the leading zero quotient bits
// and spends two clocks on each of the last Q_W bits, the low half of the
// trial remainder in the first and the high half with the low carry in the
// second. The partial remainder may go negative (non-restoring), and the
// next add or subtract is chosen with the high half, so neither clock holds
// a compare in front of its adder. done rises N_W clocks after start, as for
// the one-bit-per-clock divider, so 2 Q_W must stay below N_W.
module bdg_acq_frac_div #(
    parameter int N_W = 44,
    parameter int D_W = 39,
    parameter int Q_W = 9
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           start,
    input  logic [N_W-1:0] dividend,
    input  logic [D_W-1:0] divisor,
    output logic           done,
    output logic [Q_W-1:0] quotient
);

  localparam int COUNT_W = $clog2(N_W + 1);
  localparam int TRIAL_W = D_W + 2;
  localparam int LOW_W = TRIAL_W / 2;
  localparam int HIGH_W = TRIAL_W - LOW_W;
  localparam int STEP_W = $clog2(Q_W + 1);

  // Two clocks per quotient bit must end before the N_W-clock done
  if (2 * Q_W >= N_W) begin : g_width_check
    $fatal(1, "bdg_acq_frac_div: 2*Q_W (%0d) must be below N_W (%0d)", 2 * Q_W, N_W);
  end

  logic [COUNT_W-1:0] remaining;
  logic [ STEP_W-1:0] steps;
  logic               high_phase;
  // Partial remainder in [-divisor, divisor)
  logic [      D_W:0] remainder;
  logic [    Q_W-1:0] bits;
  logic [TRIAL_W-1:0] operand;
  logic               carry_in;
  logic [    LOW_W:0] low_sum;
  logic [  LOW_W-1:0] low_q;
  logic               low_carry;
  logic [ HIGH_W-1:0] high_sum;
  logic [TRIAL_W-1:0] shifted;
  logic [TRIAL_W-1:0] trial;
  logic [    D_W-1:0] denominator;

  assign shifted = {remainder, bits[Q_W-1]};
  assign low_sum = (LOW_W + 1)'(shifted[LOW_W-1:0]) + (LOW_W + 1)'(operand[LOW_W-1:0])
      + (LOW_W + 1)'(carry_in);
  assign high_sum = shifted[TRIAL_W-1:LOW_W] + operand[TRIAL_W-1:LOW_W] + HIGH_W'(low_carry);
  assign trial = {high_sum, low_q};

  // Completion, at the same clock as the full divider
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      done      <= 1'b0;
    end else if (start) begin
      remaining <= COUNT_W'(N_W);
      done      <= 1'b0;
    end else if (remaining != '0) begin
      remaining <= remaining - 1'b1;
      done      <= remaining == COUNT_W'(1);
    end
  end

  // Steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps      <= '0;
      high_phase <= 1'b0;
    end else if (start) begin
      steps      <= STEP_W'(Q_W);
      high_phase <= 1'b0;
    end else if (steps != '0) begin
      high_phase <= !high_phase;
      if (high_phase) begin
        steps <= steps - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      denominator <= divisor;
      remainder   <= (D_W + 1)'(dividend >> Q_W);
      bits        <= dividend[Q_W-1:0];
      operand     <= ~TRIAL_W'(divisor);
      carry_in    <= 1'b1;
    end else if (steps != '0) begin
      if (!high_phase) begin
        low_q     <= low_sum[LOW_W-1:0];
        low_carry <= low_sum[LOW_W];
      end else begin
        remainder <= trial[D_W:0];
        bits      <= {bits[Q_W-2:0], !trial[TRIAL_W-1]};
        operand   <= trial[TRIAL_W-1] ? TRIAL_W'(denominator) : ~TRIAL_W'(denominator);
        carry_in  <= !trial[TRIAL_W-1];
      end
    end
  end

  assign quotient = bits;

endmodule
