// Compensation and matched filter, 33 symmetric taps from the profile. Every
// tap is computed in parallel because with a CIC ratio of 1 a sample can
// arrive every clock: pre-add the mirrored pair, multiply, then a pipelined
// adder tree with one add level per stage. The first sample of a run clears
// the delay line.
module bdg_fe_fir
  import bdg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic               in_first,
    input logic signed [17:0] in_i,
    input logic signed [17:0] in_q,

    input logic [FIR_HALF_TAPS-1:0][FIR_COEF_W-1:0] taps,

    output logic               out_valid,
    output logic               out_first,
    output logic signed [17:0] out_i,
    output logic signed [17:0] out_q
);

  localparam int RAILS = 2;
  localparam int TAPS = 2 * FIR_HALF_TAPS - 1;
  localparam int DATA_W = 18;
  localparam int PAIR_W = DATA_W + 1;
  localparam int PRODUCT_W = PAIR_W + FIR_COEF_W;
  localparam int SUM_W = PRODUCT_W + 5;
  localparam int LEVELS = 5;
  // Delay line, pre-add, multiply, tree levels, round
  localparam int STAGES = 3 + LEVELS + 1;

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

  // Pre-add and multiply
  logic signed [PAIR_W-1:0] pair[RAILS][FIR_HALF_TAPS];
  logic signed [PRODUCT_W-1:0] product[RAILS][FIR_HALF_TAPS];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int tap = 0; tap < FIR_HALF_TAPS - 1; tap++) begin
        pair[rail][tap] <= PAIR_W'(line[rail][tap]) + PAIR_W'(line[rail][TAPS-1-tap]);
      end
      pair[rail][FIR_HALF_TAPS-1] <= PAIR_W'(line[rail][FIR_HALF_TAPS-1]);
      for (int tap = 0; tap < FIR_HALF_TAPS; tap++) begin
        product[rail][tap] <= pair[rail][tap] * $signed(taps[tap]);
      end
    end
  end

  // Adder tree: 17, 9, 5, 3, 2, 1
  logic signed [SUM_W-1:0] level_1[RAILS] [9];
  logic signed [SUM_W-1:0] level_2[RAILS] [5];
  logic signed [SUM_W-1:0] level_3[RAILS] [3];
  logic signed [SUM_W-1:0] level_4[RAILS] [2];
  logic signed [SUM_W-1:0] level_5[RAILS];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int node = 0; node < 8; node++) begin
        level_1[rail][node] <= SUM_W'(product[rail][2*node]) + SUM_W'(product[rail][2*node+1]);
      end
      level_1[rail][8] <= SUM_W'(product[rail][16]);
      for (int node = 0; node < 4; node++) begin
        level_2[rail][node] <= level_1[rail][2*node] + level_1[rail][2*node+1];
      end
      level_2[rail][4] <= level_1[rail][8];
      level_3[rail][0] <= level_2[rail][0] + level_2[rail][1];
      level_3[rail][1] <= level_2[rail][2] + level_2[rail][3];
      level_3[rail][2] <= level_2[rail][4];
      level_4[rail][0] <= level_3[rail][0] + level_3[rail][1];
      level_4[rail][1] <= level_3[rail][2];
      level_5[rail] <= level_4[rail][0] + level_4[rail][1];
    end
  end

  // Round at 2^-16 and saturate
  logic signed [ SUM_W-1:0] rounded[RAILS];
  logic signed [DATA_W-1:0] result [RAILS];

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      rounded[rail] = (level_5[rail] + SUM_W'(32768)) >>> 16;
      if (rounded[rail] > SUM_W'(131071)) begin
        result[rail] = 18'sd131071;
      end else if (rounded[rail] < -SUM_W'(131072)) begin
        result[rail] = -18'sd131072;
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
