// Front-end widths
package bdg_fe_pkg;
  import bdg_pkg::*;

  // Settings from control
  localparam int DOPPLER_W = 32;
  localparam int CIC_RATIO_W = 12;
  localparam int CIC_SHIFT_W = 6;
  localparam int CIC_GAIN_W = 16;
  localparam int AGC_TARGET_W = 12;
  localparam int AGC_SHIFT_W = 4;

  // Input word, I in the low half
  typedef struct packed {
    logic signed [IQ_IN_W-1:0] q;
    logic signed [IQ_IN_W-1:0] i;
  } bdg_fe_iq_t;

  // Mixer output and the 18-bit rails from the CIC on
  localparam int MIXED_W = IQ_IN_W + 1;
  localparam int RAIL_W = 18;
  localparam int RAIL_MAX = 2 ** (RAIL_W - 1) - 1;
  localparam int RAIL_MIN = -(2 ** (RAIL_W - 1));

endpackage
