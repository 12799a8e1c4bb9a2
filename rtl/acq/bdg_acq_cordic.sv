// Sequential vectoring CORDIC: angle of (x, y) in cycles x 2^16
module bdg_acq_cordic
  import bdg_acq_tables_pkg::*;
#(
    parameter int IN_W   = 18,
    parameter int WORK_W = 21
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic signed [IN_W-1:0] x_in,
    input  logic signed [IN_W-1:0] y_in,
    output logic                   done,
    output logic        [    15:0] angle
);

  localparam int STEPS = 16;

  logic signed [WORK_W-1:0] x;
  logic signed [WORK_W-1:0] y;
  logic signed [WORK_W-1:0] x_shift;
  logic signed [WORK_W-1:0] y_shift;
  logic signed [WORK_W-1:0] x_start;
  logic signed [WORK_W-1:0] y_start;
  logic        [       4:0] step;
  logic                     running;

  assign x_start = WORK_W'(x_in);
  assign y_start = WORK_W'(y_in);
  // The shift is picked by a one-hot copy of the step, one copy per rail, so
  // no step decode and no wide select fan-out sits in front of the adders
  logic [STEPS-1:0] x_select;
  logic [STEPS-1:0] y_select;

  always_comb begin
    x_shift = '0;
    y_shift = '0;
    for (int i = 0; i < STEPS; i++) begin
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
      x_select <= STEPS'(1);
      y_select <= STEPS'(1);
    end else if (running) begin
      x_select <= x_select << 1;
      y_select <= y_select << 1;
    end
  end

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
      running <= step != 5'(STEPS - 1);
      done    <= step == 5'(STEPS - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      if (x_in < 0) begin
        x     <= -x_start;
        y     <= -y_start;
        angle <= 16'h8000;
      end else begin
        x     <= x_start;
        y     <= y_start;
        angle <= '0;
      end
    end else if (running) begin
      if (y >= 0) begin
        x     <= x + y_shift;
        y     <= y - x_shift;
        angle <= angle + cordic_angle(step[3:0]);
      end else begin
        x     <= x - y_shift;
        y     <= y + x_shift;
        angle <= angle - cordic_angle(step[3:0]);
      end
    end
  end

endmodule
