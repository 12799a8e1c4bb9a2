// Doppler NCO and mixer. The 56-bit frequency accumulator is split in two
// 28-bit halves with the carry registered, and the phase accumulator runs one
// clock behind the low half so it always sees the finished frequency. Sine and
// cosine come from a quarter-wave table at 1,024 points per turn, corrected to
// first order with the next 13 phase bits, and the input is rotated by
// exp(-j phase).
module bdg_fe_mixer (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic               in_first,
    input logic signed [15:0] in_i,
    input logic signed [15:0] in_q,

    input logic signed [31:0] doppler,
    input logic signed [31:0] doppler_rate,

    output logic               out_valid,
    output logic               out_first,
    output logic signed [16:0] out_i,
    output logic signed [16:0] out_q
);

  localparam int HALF_W = 28;
  localparam int FREQ_W = 2 * HALF_W;
  localparam int PHASE_W = 32;
  localparam int AMP_W = 16;
  localparam int RESIDUAL_W = 13;
  localparam int ANGLE_W = 13;
  // 2 pi x 2^13, so the residual angle comes out in units of 2^-20 rad
  localparam logic [15:0] TWO_PI_SCALED = 16'd51472;
  localparam int STAGES = 6;

  logic [FREQ_W-1:0] start_freq;
  logic [FREQ_W-1:0] rate;

  assign start_freq = {doppler, 24'd0};
  assign rate = {{(FREQ_W - 32) {doppler_rate[31]}}, doppler_rate};

  // Input and flag pipeline
  logic [STAGES-1:0] valid_pipe;
  logic [STAGES-1:0] first_pipe;
  logic signed [15:0] data_i[STAGES];
  logic signed [15:0] data_q[STAGES];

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
    for (int stage = 1; stage < STAGES; stage++) begin
      data_i[stage] <= data_i[stage-1];
      data_q[stage] <= data_q[stage-1];
    end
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

  // High half and phase one clock later
  logic [HALF_W-1:0] high_now;
  logic [HALF_W-1:HALF_W-4] low_late_now;
  logic [PHASE_W-1:0] phase;
  logic [PHASE_W-1:0] phase_now;
  logic [PHASE_W-1:9] sample_phase;

  always_comb begin
    high_now = first_pipe[0] ? start_freq[FREQ_W-1:HALF_W] : freq_high;
    low_late_now = first_pipe[0] ? start_freq[HALF_W-1:HALF_W-4] : freq_low_late;
    phase_now = first_pipe[0] ? '0 : phase;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freq_high <= '0;
      freq_low_late <= '0;
      phase <= '0;
    end else if (valid_pipe[0]) begin
      freq_high <= high_now + rate[FREQ_W-1:HALF_W] + HALF_W'(freq_carry);
      freq_low_late <= freq_low[HALF_W-1:HALF_W-4];
      phase <= phase_now + {high_now, low_late_now};
    end
  end

  always_ff @(posedge clk) begin
    sample_phase <= phase_now[PHASE_W-1:9];
  end

  // Table lookup and residual angle
  logic [1:0] quadrant;
  logic [7:0] step;
  logic [AMP_W-1:0] table_direct;
  logic [AMP_W-1:0] table_mirror;
  logic [RESIDUAL_W-1:0] residual;

  always_comb begin
    quadrant = sample_phase[31:30];
    step = sample_phase[29:22];
    residual = sample_phase[21:9];
  end

  bdg_fe_sin_table u_table_direct (
      .index({1'b0, step}),
      .value(table_direct)
  );

  bdg_fe_sin_table u_table_mirror (
      .index(9'd256 - {1'b0, step}),
      .value(table_mirror)
  );

  logic signed [AMP_W-1:0] coarse_sin;
  logic signed [AMP_W-1:0] coarse_cos;
  // The low 16 bits of the scaled angle are below the table's precision
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RESIDUAL_W+16-1:0] angle_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ANGLE_W-1:0] angle_next;
  logic [ANGLE_W-1:0] angle;

  always_ff @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        coarse_sin <= $signed(table_direct);
        coarse_cos <= $signed(table_mirror);
      end
      2'd1: begin
        coarse_sin <= $signed(table_mirror);
        coarse_cos <= -$signed(table_direct);
      end
      2'd2: begin
        coarse_sin <= -$signed(table_direct);
        coarse_cos <= -$signed(table_mirror);
      end
      default: begin
        coarse_sin <= -$signed(table_mirror);
        coarse_cos <= $signed(table_direct);
      end
    endcase
    angle <= angle_next;
  end

  always_comb begin
    angle_product = (RESIDUAL_W + 16)'(residual) * (RESIDUAL_W + 16)'(TWO_PI_SCALED);
    angle_next = angle_product[16+:ANGLE_W];
  end

  // First-order correction
  logic signed [AMP_W-1:0] coarse_sin_late;
  logic signed [AMP_W-1:0] coarse_cos_late;
  logic signed [AMP_W+ANGLE_W:0] sin_correction;
  logic signed [AMP_W+ANGLE_W:0] cos_correction;

  always_ff @(posedge clk) begin
    coarse_sin_late <= coarse_sin;
    coarse_cos_late <= coarse_cos;
    sin_correction  <= coarse_cos * $signed({1'b0, angle});
    cos_correction  <= coarse_sin * $signed({1'b0, angle});
  end

  logic signed [AMP_W+1:0] fine_sin;
  logic signed [AMP_W+1:0] fine_cos;
  logic signed [AMP_W-1:0] nco_sin;
  logic signed [AMP_W-1:0] nco_cos;

  always_comb begin
    fine_sin = (AMP_W + 2)'(coarse_sin_late) + (AMP_W + 2)'((sin_correction + 31'sd524288) >>> 20);
    fine_cos = (AMP_W + 2)'(coarse_cos_late) - (AMP_W + 2)'((cos_correction + 31'sd524288) >>> 20);
  end

  always_ff @(posedge clk) begin
    nco_sin <= fine_sin > 18'sd32767 ? 16'sd32767 : fine_sin < -18'sd32767 ? -16'sd32767 :
        AMP_W'(fine_sin);
    nco_cos <= fine_cos > 18'sd32767 ? 16'sd32767 : fine_cos < -18'sd32767 ? -16'sd32767 :
        AMP_W'(fine_cos);
  end

  // Complex multiply by cos - j sin
  logic signed [31:0] product_ic;
  logic signed [31:0] product_qs;
  logic signed [31:0] product_qc;
  logic signed [31:0] product_is;

  always_ff @(posedge clk) begin
    product_ic <= data_i[4] * nco_cos;
    product_qs <= data_q[4] * nco_sin;
    product_qc <= data_q[4] * nco_cos;
    product_is <= data_i[4] * nco_sin;
  end

  logic signed [33:0] sum_i;
  logic signed [33:0] sum_q;

  always_comb begin
    sum_i = 34'(product_ic) + 34'(product_qs) + 34'sd16384;
    sum_q = 34'(product_qc) - 34'(product_is) + 34'sd16384;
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

  always_ff @(posedge clk) begin
    out_i <= 17'(sum_i >>> 15);
    out_q <= 17'(sum_q >>> 15);
  end

endmodule
