// Combiner back-end CORDIC against floating point
module tb_cmb_be_cordic;

  localparam int IN_W = 25;
  localparam real TWO_PI = 6.283185307179586;
  localparam real GAIN = 1.6467602581210654;
  localparam int TRIALS = 20000;

  logic clk = 1'b0;
  logic rst_n;
  logic start;
  logic rotate;
  logic signed [IN_W-1:0] x_in;
  logic signed [IN_W-1:0] y_in;
  logic [15:0] angle_in;
  logic done;
  logic signed [IN_W+1:0] x_out;
  logic signed [IN_W+1:0] y_out;
  logic [15:0] angle_out;

  always #5 clk = ~clk;

  bdg_cmb_be_cordic #(
      .IN_W(IN_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .rotate   (rotate),
      .x_in     (x_in),
      .y_in     (y_in),
      .angle_in (angle_in),
      .done     (done),
      .x_out    (x_out),
      .y_out    (y_out),
      .angle_out(angle_out)
  );

  int  checks = 0;
  int  errors = 0;
  real worst_angle = 0.0;
  real worst_magnitude = 0.0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("cmb_be cordic tb: %s", what);
    end
  endfunction

  // Angle difference in cycles, wrapped to [-0.5, 0.5)
  function automatic real cycles_apart(real a, real b);
    real d;
    d = a - b;
    return d - $floor(d + 0.5);
  endfunction

  function automatic int random_rail(int bits);
    int value;
    value = int'($urandom_range((1 << bits) - 1)) - (1 << (bits - 1));
    return value;
  endfunction

  task automatic run(bit mode, int xi, int yi, int angle);
    @(negedge clk);
    start = 1'b1;
    rotate = mode;
    x_in = IN_W'(xi);
    y_in = IN_W'(yi);
    angle_in = 16'(angle);
    @(negedge clk);
    start = 1'b0;
    @(posedge done);
    @(negedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    rotate = 1'b0;
    x_in = '0;
    y_in = '0;
    angle_in = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int trial = 0; trial < TRIALS; trial++) begin
      int  bits;
      int  xi;
      int  yi;
      int  angle;
      real length;
      real exact;
      real got;
      real want_x;
      real want_y;
      real slack;
      bits = $urandom_range(24, 3);
      xi   = random_rail(bits);
      yi   = random_rail(bits);
      if (trial == 4) begin
        xi = 0;
        yi = 0;
      end
      if (trial < 4) begin
        xi = trial[0] ? -(1 << 24) : (1 << 24) - 1;
        yi = trial[1] ? -(1 << 24) : (1 << 24) - 1;
      end
      length = $sqrt(real'(xi) * xi + real'(yi) * yi);
      slack  = 2.0 ** -13 * GAIN * length + 2.0;

      // Vectoring: angle and magnitude
      run(1'b0, xi, yi, 0);
      got = real'(x_out);
      check(got - GAIN * length <= slack && GAIN * length - got <= slack, $sformatf(
            "magnitude of (%0d, %0d): %0d, exact %0.1f", xi, yi, x_out, GAIN * length));
      if (GAIN * length > 0.0) begin
        real error;
        error = (got - GAIN * length) / (GAIN * length);
        if (error < 0.0) error = -error;
        if (length > 4096.0 && error > worst_magnitude) worst_magnitude = error;
      end
      if (length == 0.0) begin
        check(angle_out == 16'd0, $sformatf("angle of a zero vector: %0d", $signed(angle_out)));
      end
      if (length >= 4096.0) begin
        real error;
        exact = $atan2(real'(yi), real'(xi)) / TWO_PI;
        error = cycles_apart(real'($signed(angle_out)) / 65536.0, exact);
        check(error <= 2.0 ** -13 && error >= -(2.0 ** -13), $sformatf(
              "angle of (%0d, %0d): %0d, exact %0.2f", xi, yi, $signed(angle_out), exact * 65536.0
              ));
        if (error < 0.0) error = -error;
        if (error > worst_angle) worst_angle = error;
      end

      // Rotation by a random angle
      angle = $urandom_range(65535);
      run(1'b1, xi, yi, angle);
      want_x = GAIN *
          (real'(xi) * $cos(TWO_PI * angle / 65536.0) - real'(yi) * $sin(TWO_PI * angle / 65536.0));
      want_y = GAIN *
          (real'(xi) * $sin(TWO_PI * angle / 65536.0) + real'(yi) * $cos(TWO_PI * angle / 65536.0));
      check(
          real'(x_out) - want_x <= slack && want_x - real'(x_out) <= slack && real'(y_out) - want_y
            <= slack && want_y - real'(y_out) <= slack,
          $sformatf(
          "rotation of (%0d, %0d) by %0d: (%0d, %0d), exact (%0.1f, %0.1f)",
          xi,
          yi,
          angle,
          x_out,
          y_out,
          want_x,
          want_y
          ));
    end
    $display("cmb_be cordic: worst angle error %0.2e cycles, worst magnitude error %0.2e",
             worst_angle, worst_magnitude);
    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
