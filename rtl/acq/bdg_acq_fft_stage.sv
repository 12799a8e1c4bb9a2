// One radix-2 decimation-in-frequency SDF stage with a run-time delay of
// N >> (STAGE + 1). Odd stages are the second butterfly of a radix-2^2 pair
// and turn the last quarter of each block by -j first. A stage past the
// run-time size passes data straight through its output register.
module bdg_acq_fft_stage #(
    parameter int STAGE = 0,
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W = 18
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                en,
    input  logic                start,
    input  logic [MAX_LOG2-1:0] start_pos,
    input  logic [         3:0] fft_log2,
    input  logic [2*RAIL_W-1:0] din,
    output logic [2*RAIL_W-1:0] dout
);

  localparam int MAX_DELAY = (1 << MAX_LOG2) >> (STAGE + 1);
  localparam int DEPTH_W = $clog2(MAX_DELAY) + 1;
  localparam int WIDE_W = RAIL_W + 2;
  localparam bit SECOND_OF_PAIR = (STAGE % 2) == 1;
  localparam logic signed [WIDE_W-1:0] RAIL_MAX = WIDE_W'((1 << (RAIL_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] RAIL_MIN = -WIDE_W'(1 << (RAIL_W - 1));

  logic                       used;
  logic        [         3:0] half_bit;
  logic        [ DEPTH_W-1:0] depth;
  logic        [MAX_LOG2-1:0] pos;
  // Only the half and quarter bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [MAX_LOG2-1:0] pos_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       second_half;
  logic                       last_quarter;
  logic        [2*RAIL_W-1:0] line_in;
  logic        [2*RAIL_W-1:0] line_out;
  logic        [2*RAIL_W-1:0] result;

  logic signed [  WIDE_W-1:0] u_i;
  logic signed [  WIDE_W-1:0] u_q;
  logic signed [  WIDE_W-1:0] v_i;
  logic signed [  WIDE_W-1:0] v_q;
  logic signed [  WIDE_W-1:0] sum_i;
  logic signed [  WIDE_W-1:0] sum_q;
  logic signed [  WIDE_W-1:0] diff_i;
  logic signed [  WIDE_W-1:0] diff_q;

  function automatic logic [RAIL_W-1:0] halve(input logic signed [WIDE_W-1:0] value);
    logic signed [WIDE_W-1:0] rounded;
    rounded = (value + WIDE_W'(1)) >>> 1;
    if (rounded > RAIL_MAX) begin
      return RAIL_MAX[RAIL_W-1:0];
    end else if (rounded < RAIL_MIN) begin
      return RAIL_MIN[RAIL_W-1:0];
    end
    return rounded[RAIL_W-1:0];
  endfunction

  // Run-time geometry
  assign used = 4'(STAGE) < fft_log2;
  assign half_bit = fft_log2 - 4'(STAGE) - 4'd1;
  assign depth = used ? DEPTH_W'(1) << half_bit : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos <= '0;
    end else if (start) begin
      pos <= start_pos;
    end else if (en) begin
      pos <= pos + 1'b1;
    end
  end

  assign pos_shifted = pos >> half_bit;
  assign second_half = pos_shifted[0];
  if (SECOND_OF_PAIR) begin : g_turn
    assign last_quarter = pos_shifted[1] && pos_shifted[0];
  end else begin : g_no_turn
    assign last_quarter = 1'b0;
  end

  // Butterfly
  // The turn by -j swaps the rails and flips the adder and subtractor on Q,
  // so no negation sits in front of the add.
  assign u_i = WIDE_W'($signed(line_out[RAIL_W-1:0]));
  assign u_q = WIDE_W'($signed(line_out[2*RAIL_W-1:RAIL_W]));
  always_comb begin
    if (last_quarter) begin
      v_i    = WIDE_W'($signed(din[2*RAIL_W-1:RAIL_W]));
      v_q    = WIDE_W'($signed(din[RAIL_W-1:0]));
      sum_q  = u_q - v_q;
      diff_q = u_q + v_q;
    end else begin
      v_i    = WIDE_W'($signed(din[RAIL_W-1:0]));
      v_q    = WIDE_W'($signed(din[2*RAIL_W-1:RAIL_W]));
      sum_q  = u_q + v_q;
      diff_q = u_q - v_q;
    end
  end
  assign sum_i  = u_i + v_i;
  assign diff_i = u_i - v_i;

  always_comb begin
    if (!used) begin
      result  = din;
      line_in = din;
    end else if (!second_half) begin
      result  = line_out;
      line_in = din;
    end else begin
      result  = {halve(sum_q), halve(sum_i)};
      line_in = {halve(diff_q), halve(diff_i)};
    end
  end

  bdg_acq_delay #(
      .MAX_DEPTH(MAX_DELAY),
      .WIDTH    (2 * RAIL_W)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(start),
      .en     (en && used),
      .depth  (depth),
      .din    (line_in),
      .dout   (line_out)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      dout <= result;
    end
  end

endmodule
