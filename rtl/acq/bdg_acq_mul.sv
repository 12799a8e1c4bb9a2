// Sequential shift-add multiplier, one bit of b per clock, LSB first, so
// each step adds only the width of a. The addend for the next step is picked
// a clock ahead, so the bit of b does not drive a wide mux in front of the
// adder.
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
  logic [    A_W-1:0] addend;
  logic [      A_W:0] partial;

  assign partial = (A_W + 1)'(product[A_W+B_W-1:B_W]) + (A_W + 1)'(addend);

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
      addend       <= b[0] ? a : '0;
      product      <= {{A_W{1'b0}}, b};
    end else if (remaining != '0) begin
      addend  <= product[1] ? multiplicand : '0;
      product <= {partial, product[B_W-1:1]};
    end
  end

endmodule
