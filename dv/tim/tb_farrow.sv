// Farrow interpolator against the cubic Lagrange formula
module tb_farrow;
  import bdg_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int CASES = 20_000;
  localparam int LATENCY = 7;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic in_valid;
  logic [15:0] mu;
  bdg_sample_t tap_old;
  bdg_sample_t tap_base;
  bdg_sample_t tap_next;
  bdg_sample_t tap_far;
  logic out_valid;
  logic signed [SYMBOL_W-1:0] out_i;
  logic signed [SYMBOL_W-1:0] out_q;

  bdg_tim_farrow dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .mu       (mu),
      .tap_old  (tap_old),
      .tap_base (tap_base),
      .tap_next (tap_next),
      .tap_far  (tap_far),
      .out_valid(out_valid),
      .out_i    (out_i),
      .out_q    (out_q)
  );

  int checks = 0;
  int errors = 0;
  int exact = 0;
  int cycle = 0;
  int sent = 0;
  int issue_cycle[$];
  int expect_i[$];
  int expect_q[$];
  string stimulus[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // Six times the cubic through x[n-1..n+2] at n + mu, rounded and saturated
  function automatic int model(int xm, int x0, int x1, int x2, real t);
    real c3 = -xm + 3.0 * x0 - 3.0 * x1 + x2;
    real c2 = 3.0 * xm - 6.0 * x0 + 3.0 * x1;
    real c1 = -2.0 * xm - 3.0 * x0 + 6.0 * x1 - x2;
    real y = 6.0 * x0 + ((c3 * t + c2) * t + c1) * t;
    int  r = $rtoi($floor(y + 0.5));
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return r;
  endfunction

  // Full-scale, small and edge values, so the saturation and the low bits are both reached
  function automatic int pick_sample(int style);
    case (style)
      0: return $urandom_range(0, 4095) - 2048;
      1: return $urandom_range(0, 63) - 32;
      default: return ($urandom_range(0, 1) != 0) ? 2047 : -2048;
    endcase
  endfunction

  function automatic logic [15:0] pick_mu();
    case ($urandom_range(
        0, 5
    ))
      0: return 16'd0;
      1: return 16'hFFFF;
      2: return 16'h8000;
      default: return 16'($urandom());
    endcase
  endfunction

  always @(posedge clk) begin
    #2;
    if (rst_n && out_valid) begin
      int seen_i;
      int seen_q;
      int want_i;
      int want_q;
      int started;
      string what;
      seen_i = out_i;
      seen_q = out_q;
      if (expect_i.size() == 0) begin
        errors++;
        $error("output with no input pending");
      end else begin
        want_i = expect_i.pop_front();
        want_q = expect_q.pop_front();
        started = issue_cycle.pop_front();
        what = stimulus.pop_front();
        checks += 2;
        if (seen_i == want_i && seen_q == want_q) exact++;
        if (cycle - started != LATENCY) begin
          errors++;
          $error("latency %0d, expected %0d (%s)", cycle - started, LATENCY, what);
        end
        if (seen_i - want_i > 1 || want_i - seen_i > 1 || seen_q - want_q > 1 || want_q - seen_q > 1) begin
          errors++;
          $error("%s: expected i %0d q %0d, seen i %0d q %0d", what, want_i, want_q, seen_i,
                 seen_q);
        end
      end
    end
  end

  initial begin
    int xi[4];
    int xq[4];
    int style;
    real t;
    in_valid = 1'b0;
    mu = '0;
    tap_old = '0;
    tap_base = '0;
    tap_next = '0;
    tap_far = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    while (sent < CASES) begin
      @(posedge clk);
      #1;
      in_valid = ($urandom_range(0, 3) != 0);
      style = $urandom_range(0, 9);
      style = (style < 6) ? 0 : (style < 9) ? 1 : 2;
      for (int t = 0; t < 4; t++) begin
        xi[t] = pick_sample(style);
        xq[t] = pick_sample(style);
      end
      mu = pick_mu();
      tap_old.i = 12'(xi[0]);
      tap_old.q = 12'(xq[0]);
      tap_base.i = 12'(xi[1]);
      tap_base.q = 12'(xq[1]);
      tap_next.i = 12'(xi[2]);
      tap_next.q = 12'(xq[2]);
      tap_far.i = 12'(xi[3]);
      tap_far.q = 12'(xq[3]);
      if (in_valid) begin
        t = mu / 65536.0;
        expect_i.push_back(model(xi[0], xi[1], xi[2], xi[3], t));
        expect_q.push_back(model(xq[0], xq[1], xq[2], xq[3], t));
        issue_cycle.push_back(cycle);
        stimulus.push_back($sformatf(
                           "i %0d %0d %0d %0d q %0d %0d %0d %0d mu %0d",
                           xi[0],
                           xi[1],
                           xi[2],
                           xi[3],
                           xq[0],
                           xq[1],
                           xq[2],
                           xq[3],
                           mu
                           ));
        sent++;
      end
    end
    @(posedge clk);
    #1;
    in_valid = 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    #3;
    if (expect_i.size() != 0) begin
      errors++;
      $error("%0d results missing", expect_i.size());
    end
    $display("farrow: %0d cases, %0d exactly equal to the rounded formula", sent, exact);
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
