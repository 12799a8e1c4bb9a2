// AGC: scales the filtered samples by a 20-bit gain (1.0 is 2^16, which drops
// six bits) to the 12-bit output and moves the gain toward the target level
// of |I| + |Q| by G e 2^-(12 + shift) per output sample. The update takes
// seven clocks after the output, so at high output rates a few samples still
// see the previous gain. The first sample of a run restarts the gain at 1.0
// and discards updates of older samples.
module bdg_fe_agc
  import bdg_pkg::*;
  import bdg_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input logic                     in_first,
    input logic signed [RAIL_W-1:0] in_i,
    input logic signed [RAIL_W-1:0] in_q,

    input logic [AGC_TARGET_W-1:0] target,
    input logic [ AGC_SHIFT_W-1:0] shift,
    input logic                    hold,

    output logic        out_valid,
    output bdg_sample_t out_sample
);

  localparam int DATA_W = RAIL_W;
  localparam int GAIN_W = 20;
  localparam int PRODUCT_W = DATA_W + GAIN_W + 1;
  localparam logic [GAIN_W-1:0] UNITY = GAIN_W'(65536);
  localparam logic [GAIN_W-1:0] GAIN_MIN = GAIN_W'(256);
  localparam logic signed [GAIN_W+1:0] NEXT_MIN = (GAIN_W + 2)'(GAIN_MIN);
  localparam logic signed [GAIN_W+1:0] NEXT_MAX = (GAIN_W + 2)'((1 << GAIN_W) - 1);
  localparam int ERROR_W = 14;
  localparam int STEP_W = GAIN_W + ERROR_W + 1;
  localparam int STEP_SHIFT = 12;
  localparam int STEP_SHIFT_W = AGC_SHIFT_W + 1;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));

  localparam int SUM_LATENCY = 4;
  localparam int UPDATE_STAGES = SUM_LATENCY + 2;

  logic [GAIN_W-1:0] gain;

  // Input and applied gain. The Q rail runs one clock behind the I rail with
  // its own copy of the gain, which halves the fan-out of the gain register.
  logic signed [DATA_W-1:0] in_q_early;
  logic signed [DATA_W-1:0] data[2][1];
  logic signed [GAIN_W:0] gain_applied[2][1];

  always_ff @(posedge clk) begin
    in_q_early <= in_q;
    data[0][0] <= in_i;
    data[1][0] <= in_q_early;
    gain_applied[0][0] <= signed'({1'b0, in_first ? UNITY : gain});
    gain_applied[1][0] <= gain_applied[0][0];
  end

  // Scale with the rounding offset
  logic signed [PRODUCT_W-1:0] product[2];
  logic signed [PRODUCT_W-1:0] product_i_late;

  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    bdg_fe_product_sum #(
        .TERMS (1),
        .DATA_W(DATA_W),
        .COEF_W(GAIN_W + 1),
        .SUM_W (PRODUCT_W)
    ) u_scale (
        .clk   (clk),
        .data  (data[rail]),
        .coef  (gain_applied[rail]),
        .offset(PRODUCT_W'(2097152)),
        .sum   (product[rail])
    );
  end

  always_ff @(posedge clk) begin
    product_i_late <= product[0];
  end

  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [PRODUCT_W-1:0] value);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = value >>> 22;
    if (rounded > PRODUCT_W'(SAMPLE_MAX)) return SAMPLE_W'(SAMPLE_MAX);
    if (rounded < PRODUCT_W'(SAMPLE_MIN)) return SAMPLE_W'(SAMPLE_MIN);
    return SAMPLE_W'(rounded);
  endfunction

  logic [SUM_LATENCY+1:0] scale_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= '0;
      out_valid   <= 1'b0;
    end else begin
      scale_valid <= {scale_valid[SUM_LATENCY:0], in_valid};
      out_valid   <= scale_valid[SUM_LATENCY+1];
    end
  end

  // Samples of the current run. Outputs of samples taken before the first
  // sample of a run still leave, but they must not move the restarted gain.
  logic [SUM_LATENCY+1:0] scale_current;
  logic out_current;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_current <= '0;
      out_current   <= 1'b0;
    end else if (in_valid && in_first) begin
      scale_current <= (SUM_LATENCY + 2)'(1);
      out_current   <= 1'b0;
    end else begin
      scale_current <= {scale_current[SUM_LATENCY:0], in_valid};
      out_current   <= scale_current[SUM_LATENCY+1];
    end
  end

  always_ff @(posedge clk) begin
    out_sample.i <= saturate(product_i_late);
    out_sample.q <= saturate(product[1]);
  end

  // Gain update from each output sample
  logic [UPDATE_STAGES-1:0] update_valid;
  logic signed [ERROR_W-1:0] level_error[1];
  logic signed [GAIN_W:0] gain_wide[1];
  logic signed [STEP_W-1:0] step_product;
  logic signed [GAIN_W+1:0] step;
  logic [SAMPLE_W-1:0] magnitude_i;
  logic [SAMPLE_W-1:0] magnitude_q;
  logic signed [GAIN_W+1:0] gain_next;

  always_comb begin
    magnitude_i = out_sample.i[SAMPLE_W-1] ? SAMPLE_W'(-out_sample.i) : SAMPLE_W'(out_sample.i);
    magnitude_q = out_sample.q[SAMPLE_W-1] ? SAMPLE_W'(-out_sample.q) : SAMPLE_W'(out_sample.q);
    gain_wide[0] = {1'b0, gain};
    gain_next = (GAIN_W + 2)'(gain) + (GAIN_W + 2)'(step);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (in_valid && in_first)) begin
      update_valid <= '0;
    end else begin
      update_valid <= {update_valid[UPDATE_STAGES-2:0], out_current && !hold};
    end
  end

  always_ff @(posedge clk) begin
    level_error[0] <= ERROR_W'(target) - ERROR_W'(magnitude_i) - ERROR_W'(magnitude_q);
  end

  bdg_fe_product_sum #(
      .TERMS (1),
      .DATA_W(ERROR_W),
      .COEF_W(GAIN_W + 1),
      .SUM_W (STEP_W)
  ) u_step (
      .clk   (clk),
      .data  (level_error),
      .coef  (gain_wide),
      .offset('0),
      .sum   (step_product)
  );

  always_ff @(posedge clk) begin
    // At most 2^33 before the shift, so 22 bits hold the step
    step <= (GAIN_W + 2)'(step_product >>> (STEP_SHIFT_W'(STEP_SHIFT) + STEP_SHIFT_W'(shift)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain <= UNITY;
    end else if (in_valid && in_first) begin
      gain <= UNITY;
    end else if (update_valid[UPDATE_STAGES-1]) begin
      if (gain_next > NEXT_MAX) begin
        gain <= '1;
      end else if (gain_next < NEXT_MIN) begin
        gain <= GAIN_MIN;
      end else begin
        gain <= GAIN_W'(gain_next);
      end
    end
  end

endmodule
