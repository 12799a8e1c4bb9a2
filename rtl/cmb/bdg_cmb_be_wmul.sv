// Pipelined 25 x 25 signed multiplier from four 13 x 13 partial products,
// two clocks from operands to product
module bdg_cmb_be_wmul (
    input  logic               clk,
    input  logic signed [24:0] a,
    input  logic signed [24:0] b,
    output logic signed [49:0] product
);

  logic signed [12:0] a_high;
  logic signed [12:0] a_low;
  logic signed [12:0] b_high;
  logic signed [12:0] b_low;
  logic signed [25:0] high_high;
  logic signed [25:0] high_low;
  logic signed [25:0] low_high;
  logic signed [25:0] low_low;

  // The low halves are unsigned 12-bit values in signed 13-bit operands
  assign a_high = a[24:12];
  assign a_low  = {1'b0, a[11:0]};
  assign b_high = b[24:12];
  assign b_low  = {1'b0, b[11:0]};

  always_ff @(posedge clk) begin
    high_high <= a_high * b_high;
    high_low  <= a_high * b_low;
    low_high  <= a_low * b_high;
    low_low   <= a_low * b_low;
    product   <= (50'(high_high) <<< 24) + ((50'(high_low) + 50'(low_high)) <<< 12) + 50'(low_low);
  end

endmodule
