// Fixed 27-tap halfband, decimating by two, with a bypass of equal latency.
// Only the seven mirrored pairs and the centre tap are non-zero. The output
// phase restarts at the first sample of a run, so output n follows input
// 2n + 1.
module bdg_fe_halfband
  import bdg_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input logic                     in_first,
    input logic signed [RAIL_W-1:0] in_i,
    input logic signed [RAIL_W-1:0] in_q,

    input logic enable,

    output logic                     out_valid,
    output logic                     out_first,
    output logic signed [RAIL_W-1:0] out_i,
    output logic signed [RAIL_W-1:0] out_q
);

  localparam int RAILS = 2;
  localparam int TAPS = 27;
  localparam int PAIRS = 7;
  localparam int CENTRE = 13;
  localparam int DATA_W = RAIL_W;
  localparam int PAIR_W = DATA_W + 1;
  localparam int COEF_W = 18;
  localparam int SUM_W = PAIR_W + COEF_W + 3;
  localparam int SUM_LATENCY = 4;
  // Delay line, pre-add, sum, round
  localparam int STAGES = 2 + SUM_LATENCY + 1;

  // Taps 0, 2, ..., 12 and the centre tap 13 (value / 2^17)
  localparam logic signed [COEF_W-1:0] COEF[PAIRS+1] = '{
      COEF_W'(94),
      -COEF_W'(393),
      COEF_W'(1123),
      -COEF_W'(2624),
      COEF_W'(5558),
      -COEF_W'(12047),
      COEF_W'(41067),
      COEF_W'(65536)
  };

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

  // Output phase
  logic phase;
  logic keep;
  logic first_pending;
  logic keep_first;

  always_comb begin
    keep = !in_first && phase;
    keep_first = keep && first_pending;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 1'b0;
      first_pending <= 1'b0;
    end else if (in_valid) begin
      phase <= in_first ? 1'b1 : !phase;
      first_pending <= in_first || (first_pending && !keep);
    end
  end

  logic [STAGES-1:0] keep_pipe;
  logic [STAGES-1:0] keep_first_pipe;
  logic [STAGES-1:0] valid_pipe;
  logic [STAGES-1:0] first_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep_pipe <= '0;
      keep_first_pipe <= '0;
      valid_pipe <= '0;
      first_pipe <= '0;
    end else begin
      keep_pipe <= {keep_pipe[STAGES-2:0], in_valid && keep};
      keep_first_pipe <= {keep_first_pipe[STAGES-2:0], in_valid && keep_first};
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
      first_pipe <= {first_pipe[STAGES-2:0], in_valid && in_first};
    end
  end

  // Pre-add, with the centre tap as a term of its own
  logic signed [PAIR_W-1:0] term[RAILS] [PAIRS+1];
  logic signed [ SUM_W-1:0] sum [RAILS];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int index = 0; index < PAIRS; index++) begin
        term[rail][index] <= PAIR_W'(line[rail][2*index]) + PAIR_W'(line[rail][TAPS-1-2*index]);
      end
      term[rail][PAIRS] <= PAIR_W'(line[rail][CENTRE]);
    end
  end

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    bdg_fe_product_sum #(
        .TERMS (PAIRS + 1),
        .DATA_W(PAIR_W),
        .COEF_W(COEF_W),
        .SUM_W (SUM_W)
    ) u_sum (
        .clk   (clk),
        .data  (term[rail]),
        .coef  (COEF),
        .offset(SUM_W'(65536)),
        .sum   (sum[rail])
    );
  end

  // Bypass path of the same length
  logic signed [DATA_W-1:0] bypass_i[STAGES-1];
  logic signed [DATA_W-1:0] bypass_q[STAGES-1];

  always_ff @(posedge clk) begin
    bypass_i[0] <= in_i;
    bypass_q[0] <= in_q;
    for (int stage = 1; stage < STAGES - 1; stage++) begin
      bypass_i[stage] <= bypass_i[stage-1];
      bypass_q[stage] <= bypass_q[stage-1];
    end
  end

  // Round at 2^-17 and saturate
  logic signed [ SUM_W-1:0] rounded[RAILS];
  logic signed [DATA_W-1:0] result [RAILS];

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      rounded[rail] = sum[rail] >>> 17;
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
      out_valid <= enable ? keep_pipe[STAGES-2] : valid_pipe[STAGES-2];
      out_first <= enable ? keep_first_pipe[STAGES-2] : first_pipe[STAGES-2];
    end
  end

  always_ff @(posedge clk) begin
    out_i <= enable ? result[0] : bypass_i[STAGES-2];
    out_q <= enable ? result[1] : bypass_q[STAGES-2];
  end

endmodule
