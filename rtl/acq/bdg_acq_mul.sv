// Sequential shift-add multiplier, one bit of b per clock, LSB first, so
// each step adds only the width of a
module bdg_acq_mul #(
    parameter int A_W = 32,
    parameter int B_W = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic [    A_W-1:0] a,
    input  logic [    B_W-1:0] b,
    output logic               done,
    output logic [A_W+B_W-1:0] product
);

  localparam int COUNT_W = $clog2(B_W + 1);

  logic [    A_W-1:0] multiplicand;
  logic [COUNT_W-1:0] remaining;
  logic [      A_W:0] partial;

  assign partial = (A_W + 1)'(product[A_W+B_W-1:B_W]) + (product[0] ? (A_W + 1)'(multiplicand) : '0);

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
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      multiplicand <= a;
      product      <= {{A_W{1'b0}}, b};
    end else if (remaining != '0) begin
      product <= {partial, product[B_W-1:1]};
    end
  end

endmodule
