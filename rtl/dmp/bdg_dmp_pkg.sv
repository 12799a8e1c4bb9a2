// Demapper-local types
package bdg_dmp_pkg;

  localparam int MANT_W = 18;
  localparam int EXP_W = 12;

  // Nonnegative float: value = mant x 2^exp, mant normalized to bit 17, or zero
  typedef struct packed {
    logic signed [EXP_W-1:0] exp;
    logic [MANT_W-1:0]       mant;
  } bdg_float_t;

  typedef enum logic [2:0] {
    FOP_FLT   = 3'd0,
    FOP_MUL   = 3'd1,
    FOP_SUB   = 3'd2,
    FOP_SQRT  = 3'd3,
    FOP_RECIP = 3'd4,
    FOP_FIX   = 3'd5,
    FOP_ADD   = 3'd6
  } bdg_fop_e;

  // 1/sqrt(2)
  localparam bdg_float_t INV_SQRT2 = '{exp: -12'sd18, mant: 18'd185364};

endpackage
