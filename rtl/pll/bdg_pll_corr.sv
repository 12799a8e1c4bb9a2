// Unique-word correlator and phase ambiguity of the carrier loop. Over the
// last 64 preamble symbols and over every unique word it sums the derotated
// symbols times the known bits, and the level |z_i| + |z_q|. After a unique
// word the nearest quarter turn of the sum is the rotation, which is added
// to the measured ambiguity of the burst. In PM mode the sums run over the
// carrier arm in the PM windows, and no quarter turn is taken.
module bdg_pll_corr
  import bdg_pkg::*;
  import bdg_pll_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic pm,

    // Derotated symbol
    input logic                       z_valid,
    input logic signed [SYMBOL_W-1:0] z_i,
    input logic signed [SYMBOL_W-1:0] z_q,
    /* verilator lint_off UNUSEDSIGNAL */
    // The side record is passed whole
    input side_t                      z_side,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decision, the clock after the last symbol of a window
    output logic                        decide,
    output logic                        decide_uw,
    output logic        [QUARTER_W-1:0] rot_now,
    output logic signed [   CORR_W-1:0] lock_proj,
    output logic        [  LEVEL_W-1:0] level,
    output logic        [QUARTER_W-1:0] measured
);

  logic signed [CORR_W-1:0] corr_i;
  logic signed [CORR_W-1:0] corr_q;
  logic decide_qpsk;

  logic signed [SYMBOL_W:0] z_i_signed;
  logic signed [SYMBOL_W:0] z_q_signed;
  logic [SYMBOL_W:0] z_abs_sum;
  assign z_i_signed = z_side.known ? -(SYMBOL_W + 1)'(z_i) : (SYMBOL_W + 1)'(z_i);
  assign z_q_signed = z_side.known ? -(SYMBOL_W + 1)'(z_q) : (SYMBOL_W + 1)'(z_q);
  assign z_abs_sum = (z_i[SYMBOL_W-1] ? (SYMBOL_W + 1)'(-(SYMBOL_W + 1)'(z_i)) : (SYMBOL_W + 1)'(z_i))
      + (z_q[SYMBOL_W-1] ? (SYMBOL_W + 1)'(-(SYMBOL_W + 1)'(z_q)) : (SYMBOL_W + 1)'(z_q));

  // Quarter turn and projection
  logic [CORR_W-1:0] mag_i;
  logic [CORR_W-1:0] mag_q;
  assign mag_i = corr_i[CORR_W-1] ? CORR_W'(-corr_i) : CORR_W'(corr_i);
  assign mag_q = corr_q[CORR_W-1] ? CORR_W'(-corr_q) : CORR_W'(corr_q);

  always_comb begin
    rot_now   = 2'd0;
    lock_proj = corr_i;
    if (pm) begin
      lock_proj = corr_i;
    end else if (decide_uw) begin
      if (!decide_qpsk || mag_i >= mag_q) begin
        rot_now   = corr_i[CORR_W-1] ? 2'd2 : 2'd0;
        lock_proj = corr_i[CORR_W-1] ? -corr_i : corr_i;
      end else begin
        rot_now   = corr_q[CORR_W-1] ? 2'd3 : 2'd1;
        lock_proj = corr_q[CORR_W-1] ? -corr_q : corr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_i <= '0;
      corr_q <= '0;
      level <= '0;
      decide <= 1'b0;
      decide_uw <= 1'b0;
      decide_qpsk <= 1'b0;
      measured <= '0;
    end else begin
      // Correlation windows
      if (z_valid && (z_side.corr_first || z_side.corr_uw || z_side.kind == KIND_PRE
          || z_side.corr_window)) begin
        if (z_side.corr_first) begin
          corr_i <= CORR_W'(z_i_signed);
          corr_q <= CORR_W'(z_q_signed);
          level  <= LEVEL_W'(z_abs_sum);
        end else begin
          corr_i <= corr_i + CORR_W'(z_i_signed);
          corr_q <= corr_q + CORR_W'(z_q_signed);
          level  <= level + LEVEL_W'(z_abs_sum);
        end
      end
      decide <= z_valid && z_side.corr_last;
      decide_uw <= z_valid && z_side.corr_last && z_side.corr_uw;
      decide_qpsk <= z_side.qpsk;

      if (start) measured <= '0;
      else if (decide && decide_uw) measured <= measured + rot_now;
    end
  end

endmodule
