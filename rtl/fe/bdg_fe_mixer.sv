// Doppler NCO and mixer. The 56-bit frequency accumulator is split in two
// 28-bit halves with the carry registered, and the phase accumulator runs one
// clock behind the low half so it always sees the finished frequency. Sine and
// cosine come from a quarter-wave table at 1,024 points per turn, corrected to
// first order with the next 13 phase bits, and the input is rotated by
// exp(-j phase).
module bdg_fe_mixer
  import bdg_pkg::*;
  import bdg_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      in_valid,
    input logic                      in_first,
    input logic signed [IQ_IN_W-1:0] in_i,
    input logic signed [IQ_IN_W-1:0] in_q,

    input logic signed [DOPPLER_W-1:0] doppler,
    input logic signed [DOPPLER_W-1:0] doppler_rate,

    output logic                      out_valid,
    output logic                      out_first,
    output logic signed [MIXED_W-1:0] out_i,
    output logic signed [MIXED_W-1:0] out_q
);

  localparam int HALF_W = 28;
  localparam int FREQ_W = 2 * HALF_W;
  localparam int PHASE_W = 32;
  localparam int AMP_W = 16;
  localparam int AMP_MAX = 2 ** (AMP_W - 1) - 1;
  localparam int QUADRANT_W = 2;
  localparam int STEP_W = 8;
  localparam int RESIDUAL_W = 13;
  localparam int STEP_LSB = PHASE_W - QUADRANT_W - STEP_W;
  localparam int RESIDUAL_LSB = STEP_LSB - RESIDUAL_W;
  localparam int ANGLE_W = 13;
  // 2 pi x 2^13, so the residual angle comes out in units of 2^-20 rad
  localparam int TWO_PI_W = 16;
  localparam logic [TWO_PI_W-1:0] TWO_PI_SCALED = TWO_PI_W'(51472);
  localparam int SUM_LATENCY = 4;
  localparam int CORRECTION_W = AMP_W + 20 + 2;
  localparam int MIX_W = 34;
  // Phase, table, correction, clamp, then the data meet the NCO words; the Q
  // rail runs one clock behind the I rail
  localparam int DATA_STAGES = 5 + SUM_LATENCY;
  localparam int STAGES = DATA_STAGES + SUM_LATENCY - 1;

  logic [FREQ_W-1:0] start_freq;
  logic [FREQ_W-1:0] rate;

  assign start_freq = {doppler, (FREQ_W - DOPPLER_W)'(0)};
  assign rate = {{(FREQ_W - DOPPLER_W) {doppler_rate[DOPPLER_W-1]}}, doppler_rate};

  // Input and flag pipeline
  logic [STAGES-1:0] valid_pipe;
  logic [STAGES-1:0] first_pipe;
  logic signed [IQ_IN_W-1:0] data_i[DATA_STAGES];
  logic signed [IQ_IN_W-1:0] data_q[DATA_STAGES];
  logic signed [MIXED_W-1:0] data_i_negated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      first_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
      first_pipe <= {first_pipe[STAGES-2:0], in_valid && in_first};
    end
  end

  always_ff @(posedge clk) begin
    data_i[0] <= in_i;
    data_q[0] <= in_q;
    for (int stage = 1; stage < DATA_STAGES; stage++) begin
      data_i[stage] <= data_i[stage-1];
      data_q[stage] <= data_q[stage-1];
    end
    data_i_negated <= -MIXED_W'(data_i[DATA_STAGES-2]);
  end

  // Frequency, low half on the sample's clock
  logic [HALF_W-1:0] freq_low;
  logic [HALF_W-1:HALF_W-4] freq_low_late;
  logic [HALF_W-1:0] freq_high;
  logic freq_carry;
  logic [HALF_W-1:0] low_now;

  assign low_now = in_first ? start_freq[HALF_W-1:0] : freq_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freq_low   <= '0;
      freq_carry <= 1'b0;
    end else if (in_valid) begin
      {freq_carry, freq_low} <= {1'b0, low_now} + {1'b0, rate[HALF_W-1:0]};
    end
  end

  // High half and phase one clock later. The first sample of a run loads the
  // start values here a clock early, which keeps the run-start choice off the
  // carry chains.
  logic [PHASE_W-1:0] phase;
  logic [PHASE_W-1:RESIDUAL_LSB] sample_phase;
  logic [HALF_W-1:0] high_next;
  logic [PHASE_W-1:0] phase_next;

  // Both sums are built as carry-select adders, because a single ripple over
  // 28 or 32 bits behind the enable does not fit in the clock.
  function automatic logic [PHASE_W-1:0] select_sum(logic [PHASE_W-1:0] left,
                                                    logic [PHASE_W-1:0] right, logic carry_in);
    logic [  PHASE_W/2:0] low;
    logic [PHASE_W/2-1:0] high_0;
    logic [PHASE_W/2-1:0] high_1;
    low = {1'b0, left[PHASE_W/2-1:0]} + {1'b0, right[PHASE_W/2-1:0]} + (PHASE_W / 2 + 1)'(carry_in);
    high_0 = left[PHASE_W-1:PHASE_W/2] + right[PHASE_W-1:PHASE_W/2];
    high_1 = left[PHASE_W-1:PHASE_W/2] + right[PHASE_W-1:PHASE_W/2] + 1'b1;
    return {low[PHASE_W/2] ? high_1 : high_0, low[PHASE_W/2-1:0]};
  endfunction

  always_comb begin
    high_next =
        HALF_W'(select_sum(PHASE_W'(freq_high), PHASE_W'(rate[FREQ_W-1:HALF_W]), freq_carry));
    phase_next = select_sum(phase, {freq_high, freq_low_late}, 1'b0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freq_high <= '0;
      freq_low_late <= '0;
      phase <= '0;
    end else if (in_valid && in_first) begin
      freq_high <= start_freq[FREQ_W-1:HALF_W];
      freq_low_late <= start_freq[HALF_W-1:HALF_W-4];
      phase <= '0;
    end else if (valid_pipe[0]) begin
      freq_high <= high_next;
      freq_low_late <= freq_low[HALF_W-1:HALF_W-4];
      phase <= phase_next;
    end
  end

  always_ff @(posedge clk) begin
    sample_phase <= phase[PHASE_W-1:RESIDUAL_LSB];
  end

  // Table lookup and residual angle
  logic [QUADRANT_W-1:0] quadrant;
  logic [STEP_W-1:0] step;
  logic [AMP_W-1:0] table_direct;
  logic [AMP_W-1:0] table_mirror;
  logic [RESIDUAL_W-1:0] residual;

  always_comb begin
    quadrant = sample_phase[PHASE_W-1-:QUADRANT_W];
    step = sample_phase[STEP_LSB+:STEP_W];
    residual = sample_phase[RESIDUAL_LSB+:RESIDUAL_W];
  end

  bdg_fe_sin_table u_table_direct (
      .index({1'b0, step}),
      .value(table_direct)
  );

  bdg_fe_sin_table u_table_mirror (
      .index((STEP_W + 1)'(1 << STEP_W) - {1'b0, step}),
      .value(table_mirror)
  );

  logic signed [AMP_W-1:0] coarse_sin;
  logic signed [AMP_W-1:0] coarse_cos;
  logic signed [AMP_W-1:0] coarse_sin_negated;
  // The low TWO_PI_W bits of the scaled angle are below the table's precision
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RESIDUAL_W+TWO_PI_W-1:0] angle_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ANGLE_W-1:0] angle_next;
  logic signed [ANGLE_W:0] angle[1];

  always_ff @(posedge clk) begin
    case (quadrant)
      QUADRANT_W'(0): begin
        coarse_sin <= $signed(table_direct);
        coarse_sin_negated <= -$signed(table_direct);
        coarse_cos <= $signed(table_mirror);
      end
      QUADRANT_W'(1): begin
        coarse_sin <= $signed(table_mirror);
        coarse_sin_negated <= -$signed(table_mirror);
        coarse_cos <= -$signed(table_direct);
      end
      QUADRANT_W'(2): begin
        coarse_sin <= -$signed(table_direct);
        coarse_sin_negated <= $signed(table_direct);
        coarse_cos <= -$signed(table_mirror);
      end
      default: begin
        coarse_sin <= -$signed(table_mirror);
        coarse_sin_negated <= $signed(table_mirror);
        coarse_cos <= $signed(table_direct);
      end
    endcase
    angle[0] <= {1'b0, angle_next};
  end

  always_comb begin
    angle_product = (RESIDUAL_W + TWO_PI_W)'(residual) * (RESIDUAL_W + TWO_PI_W)'(TWO_PI_SCALED);
    angle_next = angle_product[TWO_PI_W+:ANGLE_W];
  end

  // First-order correction. The coarse value enters the sum at 2^20, and
  // the cosine subtracts its correction as floor((2^19 - 1 - s a) / 2^20).
  logic signed [AMP_W-1:0] correction_data[2][1];
  logic signed [CORRECTION_W-1:0] correction_offset[2];
  logic signed [CORRECTION_W-1:0] correction_sum[2];

  always_comb begin
    correction_data[0][0] = coarse_cos;
    correction_data[1][0] = coarse_sin_negated;
    correction_offset[0]  = (CORRECTION_W'(coarse_sin) << 20) | CORRECTION_W'(524288);
    correction_offset[1]  = (CORRECTION_W'(coarse_cos) << 20) | CORRECTION_W'(524287);
  end

  for (genvar wave = 0; wave < 2; wave++) begin : g_correction
    bdg_fe_product_sum #(
        .TERMS (1),
        .DATA_W(AMP_W),
        .COEF_W(ANGLE_W + 1),
        .SUM_W (CORRECTION_W)
    ) u_sum (
        .clk   (clk),
        .data  (correction_data[wave]),
        .coef  (angle),
        .offset(correction_offset[wave]),
        .sum   (correction_sum[wave])
    );
  end

  logic signed [AMP_W+1:0] fine_sin;
  logic signed [AMP_W+1:0] fine_cos;
  logic signed [AMP_W-1:0] nco_sin;
  logic signed [AMP_W-1:0] nco_cos;

  always_comb begin
    fine_sin = (AMP_W + 2)'(correction_sum[0] >>> 20);
    fine_cos = (AMP_W + 2)'(correction_sum[1] >>> 20);
  end

  always_ff @(posedge clk) begin
    nco_sin <= fine_sin > (AMP_W + 2)'(AMP_MAX) ? AMP_W'(AMP_MAX) :
        fine_sin < -(AMP_W + 2)'(AMP_MAX) ? -AMP_W'(AMP_MAX) : AMP_W'(fine_sin);
    nco_cos <= fine_cos > (AMP_W + 2)'(AMP_MAX) ? AMP_W'(AMP_MAX) :
        fine_cos < -(AMP_W + 2)'(AMP_MAX) ? -AMP_W'(AMP_MAX) : AMP_W'(fine_cos);
  end

  // Complex multiply by cos - j sin, rounded at 2^-15. The Q rail takes its
  // own copy of the NCO words one clock later, so that each register drives
  // one rail only.
  logic signed [MIXED_W-1:0] mix_data[2][2];
  logic signed [AMP_W-1:0] mix_coef[2][2];
  logic signed [MIX_W-1:0] mix_sum[2];
  logic signed [MIX_W-1:0] mix_sum_i_late;

  always_ff @(posedge clk) begin
    mix_coef[1][0] <= nco_cos;
    mix_coef[1][1] <= nco_sin;
    mix_sum_i_late <= mix_sum[0];
  end

  always_comb begin
    mix_data[0][0] = MIXED_W'(data_i[DATA_STAGES-2]);
    mix_data[0][1] = MIXED_W'(data_q[DATA_STAGES-2]);
    mix_data[1][0] = MIXED_W'(data_q[DATA_STAGES-1]);
    mix_data[1][1] = data_i_negated;
    mix_coef[0][0] = nco_cos;
    mix_coef[0][1] = nco_sin;
  end

  for (genvar rail = 0; rail < 2; rail++) begin : g_mix
    bdg_fe_product_sum #(
        .TERMS (2),
        .DATA_W(MIXED_W),
        .COEF_W(AMP_W),
        .SUM_W (MIX_W)
    ) u_sum (
        .clk   (clk),
        .data  (mix_data[rail]),
        .coef  (mix_coef[rail]),
        .offset(MIX_W'(16384)),
        .sum   (mix_sum[rail])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
    end else begin
      out_valid <= valid_pipe[STAGES-1];
      out_first <= first_pipe[STAGES-1];
    end
  end

  assign out_i = MIXED_W'(mix_sum_i_late >>> 15);
  assign out_q = MIXED_W'(mix_sum[1] >>> 15);

endmodule
