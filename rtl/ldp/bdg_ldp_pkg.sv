// Decoder-internal types and widths
package bdg_ldp_pkg;
  import bdg_pkg::*;

  localparam int MAX_DEGREE = 48;
  localparam int EDGE_W = 6;
  localparam int MAG_W = 7;
  localparam int ROT_W = 6;
  localparam int SUB_W = 4;
  localparam int LAYER_W = ROWS_W;
  localparam int WIDE_W = POST_W + 1;
  localparam int MAG_MAX = 127;
  localparam int POST_MAX = 511;

  // One circulant read, as the sequencer hands it to the issue stage
  typedef struct packed {
    logic [BANK_ADDR_W-1:0] addr;
    logic [ROT_W-1:0]       rot;
    logic [EDGE_W-1:0]      index;
    logic                   first;
    logic                   last;
    logic [LAYER_W-1:0]     layer;
    logic [SUB_W-1:0]       sub;
  } bdg_ldp_edge_t;

  // Compressed check messages of one check
  typedef struct packed {
    logic [MAG_W-1:0]      nm1;
    logic [MAG_W-1:0]      nm2;
    logic [EDGE_W-1:0]     idx;
    logic [MAX_DEGREE-1:0] rsign;
  } bdg_ldp_msg_t;

  // What the second pass needs of one check
  typedef struct packed {
    logic [MAG_W-1:0]  nm1;
    logic [MAG_W-1:0]  nm2;
    logic [EDGE_W-1:0] idx;
    logic              sign;
  } bdg_ldp_res_t;

  // First-pass output of one circulant, kept for the second pass
  typedef struct packed {
    logic [LANES-1:0][POST_W-1:0] q;
    logic [LANES-1:0]             psign;
    logic [BANK_ADDR_W-1:0]       addr;
    logic [ROT_W-1:0]             rot;
    logic [EDGE_W-1:0]            index;
  } bdg_ldp_qent_t;

endpackage
