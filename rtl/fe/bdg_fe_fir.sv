// Compensation and matched filter, 33 symmetric taps from the profile. Every
// tap is computed in parallel because with a CIC ratio of 1 a sample can
// arrive every clock: pre-add the mirrored pair, then one pipelined sum of the
// 17 products with the rounding offset. The first sample of a run clears the
// delay line.
module bdg_fe_fir
  import bdg_pkg::*;
  import bdg_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input logic                     in_first,
    input logic signed [RAIL_W-1:0] in_i,
    input logic signed [RAIL_W-1:0] in_q,

    input logic [FIR_HALF_TAPS-1:0][FIR_COEF_W-1:0] taps,

    output logic                     out_valid,
    output logic                     out_first,
    output logic signed [RAIL_W-1:0] out_i,
    output logic signed [RAIL_W-1:0] out_q
);

  localparam int RAILS = 2;
  localparam int TAPS = 2 * FIR_HALF_TAPS - 1;
  localparam int DATA_W = RAIL_W;
  localparam int PAIR_W = DATA_W + 1;
  localparam int PRODUCT_W = PAIR_W + FIR_COEF_W;
  localparam int SUM_W = PRODUCT_W + 5;
  localparam int SUM_LATENCY = 4;
  // Delay line, pre-add, sum, round
  localparam int STAGES = 2 + SUM_LATENCY + 1;

  logic signed [DATA_W-1:0] line[RAILS][TAPS];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      line[0][0] <= in_i;
      line[1][0] <= in_q;
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int tap = 1; tap < TAPS; tap++) begin
          line[rail][tap] <= in_first ? '0 : line[rail][tap-1];
        end
      end
    end
  end

  logic [STAGES-1:0] valid_pipe;
  logic [STAGES-1:0] first_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      first_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
      first_pipe <= {first_pipe[STAGES-2:0], in_valid && in_first};
    end
  end

  // Pre-add, with the taps registered next to the multipliers. The Q rail
  // takes its copy one clock after the I rail, so synthesis cannot join the
  // two copies and each drives one rail only; the taps hold still for a run.
  logic signed [PAIR_W-1:0] pair[RAILS][FIR_HALF_TAPS];
  logic signed [FIR_COEF_W-1:0] coef[RAILS][FIR_HALF_TAPS];
  logic signed [SUM_W-1:0] sum[RAILS];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int tap = 0; tap < FIR_HALF_TAPS - 1; tap++) begin
        pair[rail][tap] <= PAIR_W'(line[rail][tap]) + PAIR_W'(line[rail][TAPS-1-tap]);
      end
      pair[rail][FIR_HALF_TAPS-1] <= PAIR_W'(line[rail][FIR_HALF_TAPS-1]);
    end
    for (int tap = 0; tap < FIR_HALF_TAPS; tap++) begin
      coef[0][tap] <= taps[tap];
      coef[1][tap] <= coef[0][tap];
    end
  end

  // Products and sum with the rounding offset
  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    bdg_fe_product_sum #(
        .TERMS (FIR_HALF_TAPS),
        .DATA_W(PAIR_W),
        .COEF_W(FIR_COEF_W),
        .SUM_W (SUM_W)
    ) u_sum (
        .clk   (clk),
        .data  (pair[rail]),
        .coef  (coef[rail]),
        .offset(SUM_W'(32768)),
        .sum   (sum[rail])
    );
  end

  // Round at 2^-16 and saturate
  logic signed [ SUM_W-1:0] rounded[RAILS];
  logic signed [DATA_W-1:0] result [RAILS];

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      rounded[rail] = sum[rail] >>> 16;
      if (rounded[rail] > SUM_W'(RAIL_MAX)) begin
        result[rail] = DATA_W'(RAIL_MAX);
      end else if (rounded[rail] < SUM_W'(RAIL_MIN)) begin
        result[rail] = DATA_W'(RAIL_MIN);
      end else begin
        result[rail] = DATA_W'(rounded[rail]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
    end else begin
      out_valid <= valid_pipe[STAGES-2];
      out_first <= first_pipe[STAGES-2];
    end
  end

  always_ff @(posedge clk) begin
    out_i <= result[0];
    out_q <= result[1];
  end

endmodule
