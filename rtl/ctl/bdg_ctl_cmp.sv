// Time compare split over two clocks: the halves are compared and registered,
// then combined. The result in a clock says whether the counter was at or past
// the target in the clock before, with the target armed then.
module bdg_ctl_cmp
  import bdg_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [TIME_W-1:0] time_now,
    input  logic [TIME_W-1:0] target,
    input  logic              arm,
    output logic              reached
);

  localparam int HALF_W = TIME_W / 2;

  logic armed;
  logic lo_ge;
  logic hi_gt;
  logic hi_eq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      lo_ge <= 1'b0;
      hi_gt <= 1'b0;
      hi_eq <= 1'b0;
    end else begin
      armed <= arm;
      lo_ge <= time_now[HALF_W-1:0] >= target[HALF_W-1:0];
      hi_gt <= time_now[TIME_W-1:HALF_W] > target[TIME_W-1:HALF_W];
      hi_eq <= time_now[TIME_W-1:HALF_W] == target[TIME_W-1:HALF_W];
    end
  end

  assign reached = armed && (hi_gt || (hi_eq && lo_ge));

endmodule
