// Sequential multiplier, signed a by unsigned b, one bit of b per clock.
// The partial product shifts right past an adder only as wide as a, so a
// wide b costs clocks rather than adder width.
module bdg_cmb_be_mul #(
    parameter int A_W = 34,
    parameter int B_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic signed [    A_W-1:0] a,
    input  logic        [    B_W-1:0] b,
    output logic                      done,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int COUNT_W = $clog2(B_W + 1);

  logic signed [    A_W-1:0] multiplicand;
  logic        [    B_W-1:0] multiplier;
  logic signed [      A_W:0] high;
  logic        [    B_W-1:0] low;
  logic signed [      A_W:0] sum;
  logic        [COUNT_W-1:0] remaining;

  assign sum = multiplier[0] ? high + (A_W + 1)'(multiplicand) : high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
      done      <= 1'b0;
    end else if (start) begin
      remaining <= COUNT_W'(B_W);
      done      <= 1'b0;
    end else if (remaining != '0) begin
      remaining <= remaining - 1'b1;
      done      <= remaining == COUNT_W'(1);
    end else begin
      done <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      multiplicand <= a;
      multiplier   <= b;
      high         <= '0;
      low          <= '0;
    end else if (remaining != '0) begin
      multiplier <= multiplier >> 1;
      high       <= sum >>> 1;
      low        <= {sum[0], low[B_W-1:1]};
    end
  end

  assign product = (A_W + B_W)'({high, low});

endmodule
