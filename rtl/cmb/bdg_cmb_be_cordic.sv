// Sequential CORDIC for the combiner's back end, one step per clock. In
// vectoring mode it returns the angle of (x, y) and its magnitude times the
// CORDIC gain; in rotation mode it turns (x, y) by the given angle, also with
// the gain. Angles are cycles x 2^16 outside and x 2^20 inside, and the
// working rails carry GUARD fraction bits so that sixteen truncated steps cost
// about one input LSB.
module bdg_cmb_be_cordic
  import bdg_cmb_be_tables_pkg::*;
#(
    parameter int IN_W  = 25,
    parameter int GUARD = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   rotate,
    input  logic signed [IN_W-1:0] x_in,
    input  logic signed [IN_W-1:0] y_in,
    input  logic        [    15:0] angle_in,
    output logic                   done,
    output logic signed [IN_W+1:0] x_out,
    output logic signed [IN_W+1:0] y_out,
    output logic        [    15:0] angle_out
);

  localparam int WORK_W = IN_W + 2 + GUARD;
  localparam int STEP_W = $clog2(CORDIC_STEPS);
  localparam logic [CORDIC_ANGLE_W-1:0] HALF_CYCLE = CORDIC_ANGLE_W'(1) << (CORDIC_ANGLE_W - 1);

  logic signed [        WORK_W-1:0] x;
  logic signed [        WORK_W-1:0] y;
  logic        [CORDIC_ANGLE_W-1:0] z;
  logic signed [        WORK_W-1:0] x_start;
  logic signed [        WORK_W-1:0] y_start;
  logic        [CORDIC_ANGLE_W-1:0] z_start;
  logic signed [        WORK_W-1:0] x_shift;
  logic signed [        WORK_W-1:0] y_shift;
  logic        [        STEP_W-1:0] step;
  logic                             running;
  logic                             rotating;
  logic                             turn_up;
  logic                             flip;
  logic                             zero;

  assign x_start = WORK_W'(x_in) <<< GUARD;
  assign y_start = WORK_W'(y_in) <<< GUARD;
  assign z_start = {angle_in, 4'b0000};
  // The shift is picked by a one-hot copy of the step, one per rail, so no
  // step decode sits in front of the adders
  logic [CORDIC_STEPS-1:0] x_select;
  logic [CORDIC_STEPS-1:0] y_select;

  always_comb begin
    x_shift = '0;
    y_shift = '0;
    for (int i = 0; i < CORDIC_STEPS; i++) begin
      if (x_select[i]) begin
        x_shift = x_shift | (x >>> i);
      end
      if (y_select[i]) begin
        y_shift = y_shift | (y >>> i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      x_select <= CORDIC_STEPS'(1);
      y_select <= CORDIC_STEPS'(1);
    end else if (running) begin
      x_select <= x_select << 1;
      y_select <= y_select << 1;
    end
  end

  // Half-turn first, so the steps only need to cover a quarter cycle
  always_comb begin
    if (rotate) begin
      flip = z_start[CORDIC_ANGLE_W-1] != z_start[CORDIC_ANGLE_W-2];
    end else begin
      flip = x_in < 0;
    end
  end

  // Step direction
  assign turn_up = rotating ? !z[CORDIC_ANGLE_W-1] : y < 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      done    <= 1'b0;
      step    <= '0;
    end else if (start) begin
      running <= 1'b1;
      done    <= 1'b0;
      step    <= '0;
    end else if (running) begin
      step    <= step + 1'b1;
      running <= step != STEP_W'(CORDIC_STEPS - 1);
      done    <= step == STEP_W'(CORDIC_STEPS - 1);
    end else begin
      done <= 1'b0;
    end
  end

  // A zero vector has angle 0, where the steps alone would end near a quarter
  always_ff @(posedge clk) begin
    if (start) begin
      zero <= !rotate && x_in == '0 && y_in == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rotating <= rotate;
      if (flip) begin
        x <= -x_start;
        y <= -y_start;
        z <= rotate ? z_start - HALF_CYCLE : HALF_CYCLE;
      end else begin
        x <= x_start;
        y <= y_start;
        z <= rotate ? z_start : '0;
      end
    end else if (running) begin
      if (turn_up) begin
        x <= x - y_shift;
        y <= y + x_shift;
        z <= z - cordic_angle(step);
      end else begin
        x <= x + y_shift;
        y <= y - x_shift;
        z <= z + cordic_angle(step);
      end
    end
  end

  assign x_out = (IN_W + 2)'(x >>> GUARD);
  assign y_out = (IN_W + 2)'(y >>> GUARD);
  assign angle_out = zero ? 16'd0 : 16'((z + CORDIC_ANGLE_W'(8)) >> 4);

endmodule
