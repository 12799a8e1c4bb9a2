// Control unit types and constants
package bdg_ctl_pkg;
  import bdg_pkg::*;

  localparam int SCHED_INDEX_W = ENTRY_W + 1;
  localparam int GROUP_DELAY_W = 24;
  localparam int INFLIGHT_W = 16;
  localparam int COUNT_W = 32;
  localparam int WORD_W = AXIL_DATA_W;
  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int WORD_LSB = $clog2(STRB_W);

  // Clocks from the first sample of pps high to the counter load
  localparam int PPS_LATENCY = 4;

  // Event compare pipeline: an event fires this many clocks after its compare
  localparam int CMP_LEAD = 2;

  // Shortest window that closes on time
  localparam int MIN_WINDOW = 4;

  // Register defaults
  localparam logic [23:0] PRE_POLY_RESET = 24'h00B400;
  localparam logic [23:0] PRE_SEED_RESET = 24'h000001;
  localparam logic [63:0] UW_RESET = 64'h0347_76C7_2728_95B0;
  localparam logic [31:0] DERAND_POLY_RESET = 32'hA300_0000;
  localparam logic [31:0] DERAND_SEED_RESET = 32'hFFFF_FFFF;
  localparam logic [5:0] ITER_CAP_RESET = 6'd25;
  localparam logic [3:0] NORM_RESET = 4'd12;

  // CTRL fields
  localparam int CTRL_RX_ENABLE = 0;
  localparam int CTRL_DMA_ENABLE = 1;
  localparam int CTRL_PAGE = 4;
  localparam int CTRL_RX_RESET = 8;
  localparam int CTRL_DMA_RESET = 9;

  // DEC_CTRL and DMA_ERR fields
  localparam int DEC_ITER_CAP = 0;
  localparam int DEC_NORM = 8;
  localparam int DMA_ERR_RESP = 0;
  localparam int DMA_ERR_RING = 4;
  localparam int DMA_ERR_HALTED = 8;

  // STATUS fields
  localparam int STATUS_WINDOW_OPEN = 0;
  localparam int STATUS_HEAD_BUSY = 1;
  localparam int STATUS_DESC_PENDING = 2;
  localparam int STATUS_RX_RESET = 8;
  localparam int STATUS_DMA_RESET = 9;
  localparam int STATUS_DMA_HALTED = 10;
  localparam int STATUS_SCHED_COUNT = 16;

  // CMB_CTRL and CMB_STATUS fields
  localparam int CMB_CTRL_ENABLE = 0;
  localparam int CMB_CTRL_MODEL_LOAD = 8;
  localparam int CMB_STATUS_ALIGNED = 0;
  localparam int CMB_STATUS_LOCKED = 1;
  localparam int CMB_STATUS_LOAD_PENDING = 8;
  localparam int CMB_BLOCK_KS = 0;
  localparam int CMB_BLOCK_KB = 8;
  localparam int CMB_HALF = 16;

  // Address windows
  localparam logic [15:0] SCHED_END = REG_SCHED_BASE + 16'(SCHED_ENTRIES * SCHED_STRIDE);
  localparam logic [15:0] PROF_END = REG_PROF_BASE + 16'(PROFILES * PROF_STRIDE);
  localparam logic [15:0] MODCOD_END =
      REG_MODCOD_BASE + 16'(MODCOD_PAGES * MODCOD_ENTRIES * MODCOD_STRIDE);
  localparam int MODCOD_WORDS = MODCOD_STRIDE / 4;
  localparam int PROF_FIR_END = PROF_FIR_TAPS + 4 * FIR_HALF_TAPS;

  // One schedule entry as software writes it
  typedef struct packed {
    logic [TIME_W-1:0]    start;
    logic [31:0]          length;
    logic signed [31:0]   doppler;
    logic signed [31:0]   doppler_rate;
    logic [PROFILE_W-1:0] mode;
  } bdg_sched_entry_t;

  // Combiner word of a profile; source 3 makes the profile invalid
  typedef struct packed {
    logic [1:0]             source;
    logic [CMB_SCALE_W-1:0] freq_scale;
  } bdg_prof_cmb_t;

  localparam logic [1:0] CMB_SOURCE_INVALID = 2'd3;

  // One receive profile as the sequencer sees it
  typedef struct packed {
    bdg_fe_prof_t             fe;
    bdg_rx_prof_t             rx;
    logic [GROUP_DELAY_W-1:0] group_delay;
    bdg_prof_cmb_t            cmb;
  } bdg_prof_t;

  // Modcod entry packing in the four table words
  localparam int MC_VALID = 0;
  localparam int MC_QPSK = 1;
  localparam int MC_CODEWORDS = 2;
  localparam int MC_LIFT_M = 8;
  localparam int MC_ROWS = 16;
  localparam int MC_COLS = 24;
  localparam int MC_CODE_BASE = 0;
  localparam int MC_CODE_LEN = 16;
  localparam int MC_PUNCT_LO_W = WORD_W;
  localparam int MC_PUNCT_HI_W = MAX_COLS_FMT - MC_PUNCT_LO_W;
  localparam int MC_PUNCT_HI = 0;
  localparam int MC_INFO_COLS = 16;

  // Bits of each modcod word that hold fields
  function automatic logic [WORD_W-1:0] modcod_mask(input int word);
    logic [WORD_W-1:0] mask;
    mask = '0;
    case (word)
      0: begin
        mask[MC_VALID] = 1'b1;
        mask[MC_QPSK] = 1'b1;
        mask[MC_CODEWORDS+:CW_INDEX_W] = '1;
        mask[MC_LIFT_M+:LIFT_W] = '1;
        mask[MC_ROWS+:ROWS_W] = '1;
        mask[MC_COLS+:COLS_W] = '1;
      end
      1: begin
        mask[MC_CODE_BASE+:CODE_ADDR_W] = '1;
        mask[MC_CODE_LEN+:CODE_LEN_W]   = '1;
      end
      2: mask = '1;
      default: begin
        mask[MC_PUNCT_HI+:MC_PUNCT_HI_W] = '1;
        mask[MC_INFO_COLS+:COLS_W] = '1;
      end
    endcase
    return mask;
  endfunction

  localparam logic [WORD_W-1:0] MC_WORD0_MASK = modcod_mask(0);
  localparam logic [WORD_W-1:0] MC_WORD1_MASK = modcod_mask(1);
  localparam logic [WORD_W-1:0] MC_WORD2_MASK = modcod_mask(2);
  localparam logic [WORD_W-1:0] MC_WORD3_MASK = modcod_mask(3);

  // Profile field positions in their words
  localparam int PF_CIC_RATIO = 0;
  localparam int PF_CIC_SHIFT = 16;
  localparam int PF_HB_ENABLE = 24;
  localparam int PF_CIC_GAIN = 0;
  localparam int PF_AGC_TARGET = 0;
  localparam int PF_AGC_SHIFT = 16;
  localparam int PF_AGC_HOLD = 24;
  localparam int PF_PREAMBLE_LEN = 0;
  localparam int PF_SEG_LEN = 16;
  localparam int PF_FFT_LOG2 = 24;
  localparam int PF_WIN_SYM = 0;
  localparam int PF_BIN_LIMIT = 16;
  localparam int PF_CFAR_ALPHA = 0;
  localparam int PF_DD_MODE = 0;
  localparam int PF_LOCK_THRESHOLD = 8;
  localparam int PF_M2M4_LOG2 = 0;
  localparam int PF_LLR_SCALE = 8;
  localparam int PF_CARRIER_MODE = 0;
  localparam int PF_SC_CYCLES = 8;
  localparam int PF_CMB_SOURCE = 0;
  localparam int PF_CMB_FREQ_SCALE = 16;

  // Limits of a valid profile
  localparam int PREAMBLE_MIN = 256;
  localparam int PREAMBLE_MAX = 8192;
  localparam int SEG_MIN = 8;
  localparam int SEG_MAX = 64;
  localparam int FFT_LOG2_MIN = 6;
  localparam int FFT_LOG2_MAX = 10;
  localparam int WIN_STEP = 32;
  localparam int WIN_MAX = 1024;
  localparam int CIC_RATIO_MAX = 2048;
  localparam int SC_CYCLES_MIN = 1;

  // Code table word packing
  localparam int CIRC_SHIFT_MOD = 0;
  localparam int CIRC_SHIFT_DIV = 8;
  localparam int CIRC_COL = 16;
  localparam int CIRC_LAYER_END = 31;

  // Gain word packing
  localparam int GAIN_SHIFT = 16;

  // Address decode
  localparam int SCHED_OFFSET_W = $clog2(SCHED_STRIDE);
  localparam int PROF_OFFSET_W = $clog2(PROF_STRIDE);

  // Byte address bits below the word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AXIL_ADDR_W-1:0] word_address(input logic [AXIL_ADDR_W-1:0] addr);
    return {addr[AXIL_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic in_sched(input logic [AXIL_ADDR_W-1:0] addr);
    logic [SCHED_OFFSET_W-1:0] offset;
    offset = SCHED_OFFSET_W'(word_address(addr));
    return addr >= REG_SCHED_BASE && addr < SCHED_END && offset <= SCHED_OFFSET_W'(SCHED_MODE);
  endfunction

  function automatic logic in_prof(input logic [AXIL_ADDR_W-1:0] addr);
    logic [PROF_OFFSET_W-1:0] offset;
    offset = PROF_OFFSET_W'(word_address(addr));
    return addr >= REG_PROF_BASE && addr < PROF_END
        && (offset <= PROF_OFFSET_W'(PROF_CMB)
        || (offset >= PROF_OFFSET_W'(PROF_FIR_TAPS) && offset < PROF_OFFSET_W'(PROF_FIR_END)));
  endfunction

  // Combiner registers among the global ones
  function automatic logic cmb_hit(input logic [AXIL_ADDR_W-1:0] word);
    case (word)
      REG_CMB_CTRL, REG_CMB_DREF, REG_CMB_WIN_DELAY, REG_CMB_BLOCK, REG_CMB_PHASE_KP,
      REG_CMB_PHASE_KI, REG_CMB_DELAY_K, REG_CMB_FREQ_K, REG_CMB_LOCK, REG_CMB_LOCK_COUNT,
      REG_CMB_WEIGHTS, REG_CMB_TAU0, REG_CMB_TAU_RATE, REG_CMB_THETA0, REG_CMB_FRINGE,
      REG_CMB_T0_LO, REG_CMB_T0_HI, REG_CMB_STATUS, REG_CMB_TAU, REG_CMB_THETA, REG_CMB_FREQ_CORR,
      REG_CMB_R0_I, REG_CMB_R0_Q, REG_CMB_POWER_A, REG_CMB_POWER_B, REG_CMB_BLOCKS:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic in_modcod(input logic [AXIL_ADDR_W-1:0] addr);
    return addr >= REG_MODCOD_BASE && addr < MODCOD_END;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [STRB_W-1:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  function automatic logic [31:0] gain_word(input bdg_gain_t gain);
    logic [31:0] word;
    word = '0;
    word[15:0] = gain.mant;
    word[GAIN_SHIFT+:6] = gain.shift;
    return word;
  endfunction

  // Gain words carry 22 bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bdg_gain_t gain_field(input logic [31:0] word);
    bdg_gain_t gain;
    gain.mant  = word[15:0];
    gain.shift = word[GAIN_SHIFT+:6];
    return gain;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
