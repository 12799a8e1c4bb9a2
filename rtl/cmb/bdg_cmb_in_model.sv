// Delay and fringe models of the combiner with the loop corrections. Both
// models are evaluated for every clock from the time counter, the 32 x 40
// products as six 16-bit partial products each, so tau of clock c comes out
// in clock c + 5 and theta, one register later, in clock c + 6. The
// corrections travel down the same pipeline, so a model load and the
// clearing of the corrections are seen together.
module bdg_cmb_in_model
  import bdg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rx_rst_n,

    input logic           [TIME_W-1:0] time_now,
    input bdg_cmb_model_t              model,
    input logic                        model_load,

    input logic                          update,
    input logic signed [  CMB_TAU_W-1:0] tau_step,
    input logic signed [CMB_THETA_W-1:0] theta_step,
    input logic signed [ CMB_RATE_W-1:0] freq_step,

    output logic signed [  CMB_TAU_W-1:0] tau,
    output logic        [CMB_THETA_W-1:0] theta,
    output logic signed [ CMB_RATE_W-1:0] freq_corr
);

  localparam int DT_W = 40;
  localparam int HALF = 16;
  localparam int PHASE_W = 48;
  localparam int MODELS = 2;
  localparam int TAU = 0;
  localparam int THETA = 1;

  // Model set in use
  bdg_cmb_model_t set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set <= '0;
    end else if (model_load) begin
      set <= model;
    end
  end

  // Loop corrections
  logic signed [CMB_TAU_W-1:0] tau_corr;
  logic [PHASE_W-1:0] phase_corr;
  logic [PHASE_W-1:0] phase_add;

  always_comb begin
    phase_add = PHASE_W'(freq_corr);
    if (update) begin
      phase_add = phase_add + {theta_step, HALF'(0)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rx_rst_n || model_load) begin
      tau_corr   <= '0;
      freq_corr  <= '0;
      phase_corr <= '0;
    end else begin
      if (update) begin
        tau_corr  <= tau_corr + tau_step;
        freq_corr <= freq_corr + freq_step;
      end
      phase_corr <= phase_corr + phase_add;
    end
  end

  // Time since the epoch and the offsets to add
  logic signed [DT_W-1:0] dt;
  logic signed [CMB_RATE_W-1:0] rate[MODELS];
  logic signed [HALF:0] negated_rate_low[MODELS];
  logic signed [HALF:0] negated_rate_high[MODELS];
  logic [31:0] tau_base[3];
  logic [31:0] theta_base[3];

  always_ff @(posedge clk) begin
    dt <= DT_W'(time_now - set.t0);
    rate[TAU] <= set.tau_rate;
    rate[THETA] <= set.fringe;
    negated_rate_low[TAU] <= -$signed({1'b0, set.tau_rate[15:0]});
    negated_rate_low[THETA] <= -$signed({1'b0, set.fringe[15:0]});
    negated_rate_high[TAU] <= -(HALF + 1)'($signed(set.tau_rate[31:16]));
    negated_rate_high[THETA] <= -(HALF + 1)'($signed(set.fringe[31:16]));
    tau_base[0] <= set.tau0 + tau_corr;
    theta_base[0] <= set.theta0 + phase_corr[PHASE_W-1-:32];
    for (int stage = 1; stage < 3; stage++) begin
      tau_base[stage]   <= tau_base[stage-1];
      theta_base[stage] <= theta_base[stage-1];
    end
  end

  // Partial products: rate = high x 2^16 + low, dt = top x 2^32 + middle x
  // 2^16 + low, the low parts unsigned. The products with the middle of dt
  // take their own copies of the rate halves to keep fan-out low. We negate
  // these copies because synthesis merges equal registers, so only their
  // lowest bit, which negation leaves alone, is still shared.
  logic [31:0] low_low[MODELS];
  logic signed [32:0] negated_low_middle[MODELS];
  logic signed [32:0] high_low[MODELS];
  logic signed [32:0] negated_high_middle[MODELS];
  logic signed [24:0] low_top[MODELS];
  logic signed [23:0] high_top[MODELS];

  always_ff @(posedge clk) begin
    for (int index = 0; index < MODELS; index++) begin
      low_low[index] <= rate[index][15:0] * dt[15:0];
      negated_low_middle[index] <= negated_rate_low[index] * $signed({1'b0, dt[31:16]});
      high_low[index] <= $signed(rate[index][31:16]) * $signed({1'b0, dt[15:0]});
      negated_high_middle[index] <= negated_rate_high[index] * $signed({1'b0, dt[31:16]});
      low_top[index] <= $signed({1'b0, rate[index][15:0]}) * $signed(dt[39:32]);
      high_top[index] <= $signed(rate[index][31:16]) * $signed(dt[39:32]);
    end
  end

  // Sums at 2^0, 2^16, 2^32 and 2^48
  logic [31:0] weight_0[MODELS];
  logic signed [33:0] weight_16[MODELS];
  logic signed [33:0] weight_32[MODELS];
  logic signed [23:0] weight_48[MODELS];

  always_ff @(posedge clk) begin
    for (int index = 0; index < MODELS; index++) begin
      weight_0[index]  <= low_low[index];
      weight_16[index] <= 34'(high_low[index]) - 34'(negated_low_middle[index]);
      weight_32[index] <= 34'(low_top[index]) - 34'(negated_high_middle[index]);
      weight_48[index] <= high_top[index];
    end
  end

  // tau = floor(P / 2^32) + base, theta = floor(P / 2^16) + base
  logic signed [34:0] tau_upper;
  logic [31:0] tau_rest;
  logic [31:0] theta_low;
  logic [31:0] theta_rest;

  always_ff @(posedge clk) begin
    tau_upper  <= 35'(weight_0[TAU][31:16]) + 35'(weight_16[TAU]);
    tau_rest   <= 32'(weight_32[TAU]) + {weight_48[TAU][15:0], HALF'(0)} + tau_base[2];
    theta_low  <= 32'(weight_0[THETA][31:16]) + 32'(weight_16[THETA]);
    theta_rest <= {weight_32[THETA][15:0], HALF'(0)} + theta_base[2];
  end

  logic [31:0] theta_early;

  always_ff @(posedge clk) begin
    tau <= 32'(tau_upper >>> HALF) + tau_rest;
    theta_early <= theta_low + theta_rest;
    theta <= theta_early;
  end

endmodule
