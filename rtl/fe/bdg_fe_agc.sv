// AGC: scales the filtered samples by a 20-bit gain (1.0 is 2^16, which drops
// six bits) to the 12-bit output and moves the gain toward the target level
// of |I| + |Q| by G e 2^-(12 + shift) per output sample. The update takes
// four clocks, so at high output rates a few samples still see the previous
// gain. The first sample of a run restarts the gain at 1.0 and discards
// updates of older samples.
module bdg_fe_agc
  import bdg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic               in_first,
    input logic signed [17:0] in_i,
    input logic signed [17:0] in_q,

    input logic [11:0] target,
    input logic [ 3:0] shift,
    input logic        hold,

    output logic        out_valid,
    output bdg_sample_t out_sample
);

  localparam int DATA_W = 18;
  localparam int GAIN_W = 20;
  localparam int PRODUCT_W = DATA_W + GAIN_W + 1;
  localparam logic [GAIN_W-1:0] UNITY = GAIN_W'(65536);
  localparam logic [GAIN_W-1:0] GAIN_MIN = GAIN_W'(256);
  localparam int ERROR_W = 14;
  localparam int STEP_W = GAIN_W + ERROR_W + 1;

  logic [GAIN_W-1:0] gain;
  logic [GAIN_W-1:0] gain_now;

  assign gain_now = in_first ? UNITY : gain;

  // Scale
  logic signed [PRODUCT_W-1:0] product_i;
  logic signed [PRODUCT_W-1:0] product_q;
  logic scale_valid;

  always_ff @(posedge clk) begin
    product_i <= in_i * $signed({1'b0, gain_now});
    product_q <= in_q * $signed({1'b0, gain_now});
  end

  function automatic logic signed [SAMPLE_W-1:0] round_saturate(logic signed [PRODUCT_W-1:0] value);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (value + PRODUCT_W'(2097152)) >>> 22;
    if (rounded > PRODUCT_W'(2047)) return 12'sd2047;
    if (rounded < -PRODUCT_W'(2048)) return -12'sd2048;
    return SAMPLE_W'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      scale_valid <= in_valid;
      out_valid   <= scale_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_sample.i <= round_saturate(product_i);
    out_sample.q <= round_saturate(product_q);
  end

  // Gain update from each output sample
  logic update_valid_1;
  logic update_valid_2;
  logic update_valid_3;
  logic signed [ERROR_W-1:0] level_error;
  logic signed [STEP_W-1:0] step_product;
  logic signed [GAIN_W+1:0] step;
  logic [SAMPLE_W-1:0] magnitude_i;
  logic [SAMPLE_W-1:0] magnitude_q;
  logic signed [GAIN_W+1:0] gain_next;

  always_comb begin
    magnitude_i = out_sample.i[SAMPLE_W-1] ? SAMPLE_W'(-out_sample.i) : SAMPLE_W'(out_sample.i);
    magnitude_q = out_sample.q[SAMPLE_W-1] ? SAMPLE_W'(-out_sample.q) : SAMPLE_W'(out_sample.q);
    gain_next   = (GAIN_W + 2)'(gain) + (GAIN_W + 2)'(step);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (in_valid && in_first)) begin
      update_valid_1 <= 1'b0;
      update_valid_2 <= 1'b0;
      update_valid_3 <= 1'b0;
    end else begin
      update_valid_1 <= out_valid && !hold;
      update_valid_2 <= update_valid_1;
      update_valid_3 <= update_valid_2;
    end
  end

  always_ff @(posedge clk) begin
    level_error <= ERROR_W'({2'b00, target}) - ERROR_W'({1'b0, magnitude_i}) -
        ERROR_W'({1'b0, magnitude_q});
    step_product <= level_error * $signed({1'b0, gain});
    // At most 2^33 before the shift, so 22 bits hold the step
    step <= (GAIN_W + 2)'(step_product >>> (5'd12 + 5'(shift)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain <= UNITY;
    end else if (in_valid && in_first) begin
      gain <= UNITY;
    end else if (update_valid_3) begin
      if (gain_next > (GAIN_W + 2)'((1 << GAIN_W) - 1)) begin
        gain <= '1;
      end else if (gain_next < (GAIN_W + 2)'(GAIN_MIN)) begin
        gain <= GAIN_MIN;
      end else begin
        gain <= GAIN_W'(gain_next);
      end
    end
  end

endmodule
