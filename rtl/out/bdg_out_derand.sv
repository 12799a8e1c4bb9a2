// Derandomizer, 64 output bits of the Galois LFSR per step.
// Stepping a register-set polynomial 64 times in one clock is too deep a
// chain, so we precompute two 32 x 32 matrices once per burst: row i of the
// output matrix gives output bit i as a parity of the state, and row k of
// the jump matrix gives state bit k 32 steps later. A step then applies the
// jump matrix twice and the output matrix to both halves.
module bdg_out_derand
  import bdg_pkg::*;
#(
    parameter int DERAND_W = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                setup,
    input  logic [DERAND_W-1:0] poly,
    input  logic [DERAND_W-1:0] seed,
    output logic                busy,
    input  logic                restart,
    input  logic                step,
    output logic [   LANES-1:0] bits
);

  // Two halves of DERAND_W bits make one bank word
  localparam int DERAND_STEPS = LANES / 2;
  localparam int COUNT_W = $clog2(DERAND_STEPS);
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(DERAND_STEPS - 1);
  localparam logic [DERAND_W-1:0] UNIT = {{(DERAND_W - 1) {1'b0}}, 1'b1};

  logic [DERAND_W-1:0] poly_q;
  logic [DERAND_W-1:0] seed_q;
  logic [COUNT_W-1:0] count;
  logic [DERAND_W-1:0] stepper;
  logic [DERAND_STEPS-1:0][DERAND_W-1:0] out_rows;
  logic [DERAND_W-1:0][DERAND_W-1:0] jump_rows;
  logic [DERAND_W-1:0] state;
  logic [DERAND_W-1:0] state_mid;
  logic [DERAND_W-1:0] state_next;
  logic [LANES-1:0] bits_next;

  // One LFSR step applied to a linear form of the state
  function automatic logic [DERAND_W-1:0] form_step(input logic [DERAND_W-1:0] form,
                                                    input logic [DERAND_W-1:0] taps);
    return {form[DERAND_W-2:0], ^(form & taps)};
  endfunction

  // Setup sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      count <= '0;
    end else if (setup) begin
      busy  <= 1'b1;
      count <= '0;
    end else if (busy) begin
      count <= count + 1'b1;
      if (count == LAST_COUNT) begin
        busy <= 1'b0;
      end
    end
  end

  // Matrices
  always_ff @(posedge clk) begin
    if (setup) begin
      poly_q  <= poly;
      seed_q  <= seed;
      stepper <= UNIT;
      for (int k = 0; k < DERAND_W; k++) begin
        jump_rows[k] <= UNIT << k;
      end
    end else if (busy) begin
      stepper <= form_step(stepper, poly_q);
      out_rows[DERAND_STEPS-1] <= stepper;
      for (int i = 0; i < DERAND_STEPS - 1; i++) begin
        out_rows[i] <= out_rows[i+1];
      end
      for (int k = 0; k < DERAND_W; k++) begin
        jump_rows[k] <= form_step(jump_rows[k], poly_q);
      end
    end
  end

  // Generator
  always_comb begin
    for (int k = 0; k < DERAND_W; k++) begin
      state_mid[k] = ^(jump_rows[k] & state);
    end
    for (int k = 0; k < DERAND_W; k++) begin
      state_next[k] = ^(jump_rows[k] & state_mid);
    end
    for (int i = 0; i < DERAND_STEPS; i++) begin
      bits_next[i] = ^(out_rows[i] & state);
      bits_next[DERAND_STEPS+i] = ^(out_rows[i] & state_mid);
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      state <= seed_q;
    end else if (step) begin
      state <= state_next;
      bits  <= bits_next;
    end
  end

endmodule
