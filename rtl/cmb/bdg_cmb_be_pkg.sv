// Widths of the combiner back end's sums and settings
package bdg_cmb_be_pkg;

  // Sub-block means r0, rp, rm
  localparam int CMB_R_W = 25;
  // Block powers per pair
  localparam int CMB_POWER_W = 24;
  // Sum of |r0|^2 over a block
  localparam int CMB_NC_SUM_W = 58;
  // Sums of early and late magnitudes
  localparam int CMB_MAG_SUM_W = 34;
  // Coherent sum
  localparam int CMB_COHERENT_W = 35;
  // Plain sum of r0 for the status
  localparam int CMB_PLAIN_W = 33;
  // Sum of the unwrapped trend phases
  localparam int CMB_PHASE_SUM_W = 34;
  // Angles, cycles x 2^16
  localparam int CMB_ANGLE_W = 16;
  // Block length settings
  localparam int CMB_LOG2_W = 4;

endpackage
