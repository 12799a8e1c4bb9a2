// Five-stage CIC decimator with gain normalization. Integrators and combs work
// in 72-bit modular arithmetic split into four 18-bit chunks, each chunk one
// clock behind the one below it so that every add is 18 bits with a registered
// carry. The decimation counter and the first-sample marker restart the phase
// and clear every state, and with a ratio of 1 the filter passes its input.
module bdg_fe_cic
  import bdg_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      in_valid,
    input logic                      in_first,
    input logic signed [MIXED_W-1:0] in_i,
    input logic signed [MIXED_W-1:0] in_q,

    input logic [CIC_RATIO_W-1:0] ratio,
    input logic [CIC_SHIFT_W-1:0] shift,
    input logic [ CIC_GAIN_W-1:0] gain,

    output logic                     out_valid,
    output logic                     out_first,
    output logic signed [RAIL_W-1:0] out_i,
    output logic signed [RAIL_W-1:0] out_q
);

  localparam int RAILS = 2;
  localparam int STAGES = 5;
  localparam int CHUNKS = 4;
  localparam int CHUNK_W = 18;
  localparam int WIDE_W = CHUNKS * CHUNK_W;
  localparam int OUT_W = RAIL_W;
  localparam int FINE_SHIFT_W = 3;
  localparam int GAIN_COEF_W = CIC_GAIN_W + 1;
  localparam int SUM_LATENCY = 4;
  localparam int NORM_STAGES = 4 + SUM_LATENCY;

  // Chunk c enters c clocks after chunk 0
  logic [WIDE_W-1:0] wide_in[RAILS];
  logic [CHUNK_W-1:0] skew[RAILS][CHUNKS][CHUNKS-1];
  logic [CHUNKS-1:0] in_valid_skew;
  logic [CHUNKS-1:0] in_first_skew;

  assign wide_in[0] = WIDE_W'(in_i);
  assign wide_in[1] = WIDE_W'(in_q);

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int chunk = 1; chunk < CHUNKS; chunk++) begin
        skew[rail][chunk][0] <= wide_in[rail][chunk*CHUNK_W+:CHUNK_W];
        for (int delay = 1; delay < chunk; delay++) begin
          skew[rail][chunk][delay] <= skew[rail][chunk][delay-1];
        end
      end
    end
  end

  logic [CHUNKS-2:0] valid_delay;
  logic [CHUNKS-2:0] first_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
      first_delay <= '0;
    end else begin
      valid_delay <= {valid_delay[CHUNKS-3:0], in_valid};
      first_delay <= {first_delay[CHUNKS-3:0], in_valid && in_first};
    end
  end

  assign in_valid_skew = {valid_delay, in_valid};
  assign in_first_skew = {first_delay, in_valid && in_first};

  // Integrators
  logic [CHUNK_W-1:0] integ[RAILS][STAGES+1][CHUNKS];
  logic integ_carry[RAILS][STAGES+1][CHUNKS];
  logic [CHUNKS-1:0] integ_valid[STAGES+1];
  logic [CHUNKS-1:0] integ_first[STAGES+1];

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      integ[rail][0][0] = wide_in[rail][CHUNK_W-1:0];
      for (int chunk = 1; chunk < CHUNKS; chunk++) begin
        integ[rail][0][chunk] = skew[rail][chunk][chunk-1];
      end
    end
    integ_valid[0] = in_valid_skew;
    integ_first[0] = in_first_skew;
  end

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_integ
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        integ_valid[stage] <= '0;
        integ_first[stage] <= '0;
      end else begin
        integ_valid[stage] <= integ_valid[stage-1];
        integ_first[stage] <= integ_first[stage-1];
      end
    end

    for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
      for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
        logic carry_in;
        logic [CHUNK_W-1:0] held;

        assign carry_in = chunk == 0 ? 1'b0 : integ_carry[rail][stage][(chunk+CHUNKS-1)%CHUNKS];
        assign held = integ_first[stage-1][chunk] ? '0 : integ[rail][stage][chunk];

        always_ff @(posedge clk) begin
          if (integ_valid[stage-1][chunk]) begin
            {integ_carry[rail][stage][chunk], integ[rail][stage][chunk]} <=
                {1'b0, held} + {1'b0, integ[rail][stage-1][chunk]} + (CHUNK_W + 1)'(carry_in);
          end
        end
      end
    end
  end

  // Decimation, phase restarted by the first sample
  logic [CIC_RATIO_W-1:0] count;
  logic [CIC_RATIO_W-1:0] count_now;
  logic keep;
  logic first_pending;
  logic keep_first;
  logic [CHUNKS-1:0] keep_skew;
  logic [CHUNKS-1:0] keep_first_skew;
  logic [CHUNKS-2:0] keep_delay;
  logic [CHUNKS-2:0] keep_first_delay;

  always_comb begin
    count_now = integ_first[STAGES][0] ? '0 : count;
    keep = ratio <= CIC_RATIO_W'(1) || count_now == ratio - CIC_RATIO_W'(1);
    keep_first = keep && (integ_first[STAGES][0] || first_pending);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      first_pending <= 1'b0;
      keep_delay <= '0;
      keep_first_delay <= '0;
    end else begin
      if (integ_valid[STAGES][0]) begin
        count <= keep ? '0 : count_now + CIC_RATIO_W'(1);
        first_pending <= (integ_first[STAGES][0] || first_pending) && !keep;
      end
      keep_delay <= {keep_delay[CHUNKS-3:0], integ_valid[STAGES][0] && keep};
      keep_first_delay <= {keep_first_delay[CHUNKS-3:0], integ_valid[STAGES][0] && keep_first};
    end
  end

  assign keep_skew = {keep_delay, keep};
  assign keep_first_skew = {keep_first_delay, keep_first};

  // Combs
  logic [CHUNK_W-1:0] comb[RAILS][STAGES+1][CHUNKS];
  logic [CHUNK_W-1:0] comb_previous[RAILS][STAGES+1][CHUNKS];
  logic comb_borrow[RAILS][STAGES+1][CHUNKS];
  logic [CHUNKS-1:0] comb_valid[STAGES+1];
  logic [CHUNKS-1:0] comb_first[STAGES+1];

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        comb[rail][0][chunk] = integ[rail][STAGES][chunk];
      end
    end
    comb_valid[0] = integ_valid[STAGES] & keep_skew;
    comb_first[0] = integ_valid[STAGES] & keep_first_skew;
  end

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_comb
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        comb_valid[stage] <= '0;
        comb_first[stage] <= '0;
      end else begin
        comb_valid[stage] <= comb_valid[stage-1];
        comb_first[stage] <= comb_first[stage-1];
      end
    end

    for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
      for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
        logic borrow_in;
        logic [CHUNK_W-1:0] delayed;
        logic [CHUNK_W:0] difference;

        assign borrow_in = chunk == 0 ? 1'b0 : comb_borrow[rail][stage][(chunk+CHUNKS-1)%CHUNKS];
        assign delayed = comb_first[stage-1][chunk] ? '0 : comb_previous[rail][stage][chunk];
        assign difference = {1'b0, comb[rail][stage-1][chunk]} - {1'b0, delayed} -
            (CHUNK_W + 1)'(borrow_in);

        always_ff @(posedge clk) begin
          if (comb_valid[stage-1][chunk]) begin
            comb[rail][stage][chunk] <= difference[CHUNK_W-1:0];
            comb_borrow[rail][stage][chunk] <= difference[CHUNK_W];
            comb_previous[rail][stage][chunk] <= comb[rail][stage-1][chunk];
          end
        end
      end
    end
  end

  // Chunks back in line, chunk c held CHUNKS - 1 - c clocks
  logic [CHUNK_W-1:0] align[RAILS][CHUNKS-1][CHUNKS-1];
  logic signed [WIDE_W-1:0] wide_out[RAILS];

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int chunk = 0; chunk < CHUNKS - 1; chunk++) begin
        align[rail][chunk][0] <= comb[rail][STAGES][chunk];
        for (int delay = 1; delay < CHUNKS - 1 - chunk; delay++) begin
          align[rail][chunk][delay] <= align[rail][chunk][delay-1];
        end
      end
    end
  end

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      wide_out[rail][WIDE_W-1-:CHUNK_W] = comb[rail][STAGES][CHUNKS-1];
      for (int chunk = 0; chunk < CHUNKS - 1; chunk++) begin
        wide_out[rail][chunk*CHUNK_W+:CHUNK_W] = align[rail][chunk][CHUNKS-2-chunk];
      end
    end
  end

  // Normalization: shift, saturate, gain with the rounding offset
  logic [NORM_STAGES-1:0] norm_valid;
  logic [NORM_STAGES-1:0] norm_first;
  logic signed [WIDE_W-1:0] coarse[RAILS];
  logic signed [WIDE_W-1:0] shifted[RAILS];
  logic signed [OUT_W-1:0] saturated[RAILS][1];
  logic signed [GAIN_COEF_W-1:0] gain_wide[RAILS][1];
  logic signed [OUT_W+GAIN_COEF_W-1:0] scaled[RAILS];
  logic signed [OUT_W+GAIN_COEF_W-1:0] rounded[RAILS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_valid <= '0;
      norm_first <= '0;
    end else begin
      norm_valid <= {norm_valid[NORM_STAGES-2:0], comb_valid[STAGES][CHUNKS-1]};
      norm_first <= {norm_first[NORM_STAGES-2:0], comb_first[STAGES][CHUNKS-1]};
    end
  end

  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      coarse[rail]  <= wide_out[rail] >>> {shift[CIC_SHIFT_W-1:FINE_SHIFT_W], FINE_SHIFT_W'(0)};
      shifted[rail] <= coarse[rail] >>> shift[FINE_SHIFT_W-1:0];
      if (shifted[rail][WIDE_W-1:OUT_W-1] == '0 || shifted[rail][WIDE_W-1:OUT_W-1] == '1) begin
        saturated[rail][0] <= shifted[rail][OUT_W-1:0];
      end else begin
        saturated[rail][0] <= shifted[rail][WIDE_W-1] ? {1'b1, {(OUT_W - 1) {1'b0}}} :
            {1'b0, {(OUT_W - 1) {1'b1}}};
      end
    end
  end

  // The Q rail takes its copy of the gain one clock after the I rail, so
  // synthesis cannot join the two copies; the gain holds still for a run.
  always_ff @(posedge clk) begin
    gain_wide[0][0] <= signed'({1'b0, gain});
    gain_wide[1][0] <= gain_wide[0][0];
  end

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_scale
    bdg_fe_product_sum #(
        .TERMS (1),
        .DATA_W(OUT_W),
        .COEF_W(GAIN_COEF_W),
        .SUM_W (OUT_W + GAIN_COEF_W)
    ) u_sum (
        .clk   (clk),
        .data  (saturated[rail]),
        .coef  (gain_wide[rail]),
        .offset((OUT_W + GAIN_COEF_W)'(16384)),
        .sum   (scaled[rail])
    );
  end

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      rounded[rail] = scaled[rail] >>> 15;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
    end else begin
      out_valid <= norm_valid[NORM_STAGES-2];
      out_first <= norm_first[NORM_STAGES-2];
    end
  end

  logic signed [OUT_W-1:0] result[RAILS];

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      if (rounded[rail] > (OUT_W + GAIN_COEF_W)'(RAIL_MAX)) begin
        result[rail] = OUT_W'(RAIL_MAX);
      end else if (rounded[rail] < (OUT_W + GAIN_COEF_W)'(RAIL_MIN)) begin
        result[rail] = OUT_W'(RAIL_MIN);
      end else begin
        result[rail] = OUT_W'(rounded[rail]);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_i <= result[0];
    out_q <= result[1];
  end

endmodule
