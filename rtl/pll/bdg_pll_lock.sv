// Lock and cycle-slip detection of the carrier loop. Every correlation window
// is tested as 256 x proj >= lock_threshold x level, over three clocks, and
// every unique word with a nonzero rotation counts one slip, as does every
// regrouping at a unique word in PM mode.
module bdg_pll_lock
  import bdg_pkg::*;
  import bdg_pll_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,

    input logic [THRESHOLD_W-1:0] lock_threshold,

    // Correlator decision
    input logic                        decide,
    input logic                        decide_uw,
    input logic        [QUARTER_W-1:0] rot_now,
    input logic signed [   CORR_W-1:0] lock_proj,
    input logic        [  LEVEL_W-1:0] level,
    input logic                        regroup_slip,

    output logic               locked,
    output logic [SLIPS_W-1:0] slips,
    output logic               busy
);

  logic lock_pending;
  logic lock_sum;
  logic [LEVEL_W/2+THRESHOLD_W-1:0] lock_high;
  logic [LEVEL_W/2+THRESHOLD_W-1:0] lock_low;
  logic [LEVEL_W+THRESHOLD_W-1:0] lock_limit;
  logic signed [CORR_W-1:0] lock_value;

  assign busy = lock_pending || lock_sum;

  logic slip_now;
  assign slip_now = (decide && decide_uw && rot_now != 2'd0) || regroup_slip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slips <= '0;
      lock_pending <= 1'b0;
      lock_sum <= 1'b0;
      lock_high <= '0;
      lock_low <= '0;
      lock_limit <= '0;
      lock_value <= '0;
      locked <= 1'b0;
    end else begin
      if (decide) begin
        lock_high  <= lock_threshold * level[LEVEL_W-1:LEVEL_W/2];
        lock_low   <= lock_threshold * level[LEVEL_W/2-1:0];
        lock_value <= lock_proj;
      end

      // Lock test: threshold products, their sum, the comparison
      lock_sum <= lock_pending;
      if (lock_pending)
        lock_limit <= ((LEVEL_W + THRESHOLD_W)'(lock_high) << (LEVEL_W / 2)) + (LEVEL_W + THRESHOLD_W)'(lock_low);
      if (lock_sum) begin
        // A negative projection never passes, the comparison below is unsigned
        locked <= !lock_value[CORR_W-1] && ((32'(lock_value) <<< 8) >= 32'(lock_limit));
      end
      lock_pending <= decide;
      if (slip_now && slips != '1) slips <= slips + SLIPS_W'(1);

      if (start) begin
        slips  <= '0;
        locked <= 1'b0;
      end
    end
  end

endmodule
