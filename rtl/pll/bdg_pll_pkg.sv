// Carrier-loop widths and the records passed between its stages
package bdg_pll_pkg;

  import bdg_pkg::SYMBOL_W;

  // Loop
  localparam int LOOP_DELAY = 8;
  localparam int DELAY_COUNT_W = 4;
  localparam int ACC_W = 48;
  localparam int HALF_W = ACC_W / 2;
  localparam int ERR_W = 18;
  localparam int GAIN_PRODUCT_W = ERR_W + 17;
  localparam int SHIFT_W = 6;
  localparam int QUARTER_W = 2;
  localparam int PHASE_INDEX_W = 10;
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_PTR_W = 4;

  // Unique-word correlator and lock test
  localparam int CORR_W = SYMBOL_W + 7;
  localparam int LEVEL_W = SYMBOL_W + 8;
  localparam int THRESHOLD_W = 8;

  // Burst layout
  localparam int PRE_W = 14;
  localparam int HDR_COUNT_W = 8;
  localparam int LFSR_W = 24;
  localparam int UW_COUNT_W = 7;
  localparam int PAY_W = 16;

  // PM mode: chips per symbol, grouping offsets and their correlations
  localparam int CHIP_POS_W = 6;
  localparam int OFFSET_W = 3;
  localparam int OFFSETS = 5;
  localparam int REACH = 2;
  localparam int ARM_W = SYMBOL_W + 6;
  localparam int SCALE_W = 3;
  localparam int METRIC_W = 30;
  localparam int CHECK_SYMBOLS = 64;
  localparam int CHECK_W = SYMBOL_W + 7;

  typedef enum logic [1:0] {
    KIND_PRE,
    KIND_HDR,
    KIND_UW,
    KIND_PAY
  } kind_e;

  // Side information that travels with a symbol
  typedef struct packed {
    kind_e                kind;
    logic                 known;
    logic                 pre_gain;
    logic                 qpsk;
    logic [QUARTER_W-1:0] tag;
    logic                 corr_first;
    logic                 corr_last;
    logic                 corr_uw;
    logic                 pm;
    logic                 chip_first;
    logic                 chip_last;
    logic                 chip_odd;
    logic                 flip;
    logic                 data_flip;
    logic                 check;
    logic                 check_last;
    logic                 search_negate;
    logic                 corr_window;
    logic [QUARTER_W-1:0] rot;
    logic                 search;
    logic                 search_last;
    logic                 search_half;
    logic                 search_uw;
  } side_t;

  // Unshifted gain products of one symbol, and its unique-word rotation
  typedef struct packed {
    logic signed [GAIN_PRODUCT_W-1:0] product1;
    logic signed [GAIN_PRODUCT_W-1:0] product2;
    logic signed [GAIN_PRODUCT_W-1:0] product3;
    logic [SHIFT_W-1:0]               shift1;
    logic [SHIFT_W-1:0]               shift2;
    logic [SHIFT_W-1:0]               shift3;
    logic [QUARTER_W-1:0]             rot;
  } loop_err_t;

endpackage
