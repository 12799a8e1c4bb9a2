// Budgie-BDM shared definitions
package bdg_pkg;

  // Fixed geometry
  localparam int LANES = 64;
  localparam int IQ_IN_W = 16;
  localparam int SAMPLE_W = 12;
  localparam int SYMBOL_W = 16;
  localparam int LLR_W = 6;
  localparam int MSG_W = 8;
  localparam int POST_W = 10;
  localparam int TIME_W = 64;
  localparam int BURST_ID_W = 8;
  localparam int SCHED_ENTRIES = 16;
  localparam int ENTRY_W = 4;
  localparam int PROFILES = 4;
  localparam int PROFILE_W = 2;
  localparam int MODCOD_ENTRIES = 64;
  localparam int MODCOD_IDX_W = 6;
  localparam int MODCOD_PAGES = 2;
  localparam int MODCOD_ADDR_W = MODCOD_IDX_W + 1;
  localparam int FIR_HALF_TAPS = 17;
  localparam int FIR_COEF_W = 18;
  localparam int RING_INDEX_W = 17;
  localparam int HEADER_SYMBOLS = 128;
  localparam int UW_SYMBOLS = 64;
  localparam int PREAMBLE_LEN_W = 14;
  localparam int PAYLOAD_SYMBOLS_W = 16;
  localparam int MAX_CODEWORDS = 63;
  localparam int CW_INDEX_W = 6;
  localparam int ITERATIONS_W = 6;
  localparam int PRE_LFSR_W = 24;
  localparam int DERAND_POLY_W = 32;
  localparam int NORM_W = 4;
  localparam int PEAK_BIN_W = 10;
  localparam int PEAK_HYP_W = 11;
  localparam int SLIPS_W = 8;

  // Residual-carrier PM: subcarrier cycles per symbol, 1 to 16
  localparam int SC_CYCLES_W = 5;
  localparam int SC_CYCLES_MAX = 16;
  localparam int PM_CHIPS_MAX = 8192;
  localparam int PM_WIN_PER_CYCLE = 8;

  // Code geometry limits of the table format
  localparam int MAX_LIFT = 16;
  localparam int LIFT_W = 5;
  localparam int COLS_W = 6;
  localparam int ROWS_W = 5;
  localparam int MAX_COLS_FMT = 48;
  localparam int MAX_ROWS_FMT = 24;
  localparam int MAX_INFO_COLS = 47;
  localparam int CODE_ADDR_W = 11;
  localparam int CODE_LEN_W = 12;
  localparam int SHIFT_DIV_W = 6;
  localparam int SHIFT_MOD_W = 4;

  // Banks
  localparam int BANKS = 3;
  localparam int BANK_ID_W = 2;
  localparam int BANK_WORDS = MAX_COLS_FMT * MAX_LIFT;
  localparam int BANK_ADDR_W = 10;
  localparam int BANK_DATA_W = LANES * POST_W;
  localparam int BANK_RD_LATENCY = 2;

  // Host side
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int AXI_PROT_W = 3;
  localparam int AXI_RESP_W = 2;
  localparam int AXI_ID_W = 4;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int REC_BEATS_W = 10;
  localparam int FRAME_HEADER_BYTES = 32;
  localparam int STATUS_RECORD_BYTES = 64;
  localparam int RING_OFFSET_W = 32;
  localparam int RINGS = 2;

  // Replay starts this many samples ahead of the detected preamble
  localparam int REPLAY_LEAD = 8;

  // Capture ring words and overrun counts
  localparam int RING_WORD_LANES = 4;
  localparam int OVERRUN_COUNT_W = 32;
  localparam int OVERRUN_EVENT_W = 16;

  // Soft reset length in clocks
  localparam int RX_RESET_CYCLES = 16;

  // Record types, in byte 3 of the first word of every record
  localparam int REC_TYPE_W = 8;
  localparam logic [REC_TYPE_W-1:0] REC_TYPE_FRAME = 8'hF5;
  localparam logic [REC_TYPE_W-1:0] REC_TYPE_STATUS = 8'h5A;

  localparam logic [31:0] BDG_ID_VALUE = 32'hBD60_0100;

  // Two-antenna combiner: delays in input samples x 2^16, phases in cycles
  // x 2^32, rates per clock x 2^48
  localparam int CMB_TAU_W = 32;
  localparam int CMB_THETA_W = 32;
  localparam int CMB_RATE_W = 32;
  localparam int CMB_DREF_W = 16;
  localparam int CMB_DECIM_W = 13;
  localparam int CMB_SCALE_W = 16;
  localparam int CMB_WIN_DELAY_W = 24;
  localparam int CMB_LATENCY = 16;

  // ---------------------------------------------------------------------------
  // Basic data types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } bdg_sample_t;

  typedef struct packed {
    logic signed [SYMBOL_W-1:0] q;
    logic signed [SYMBOL_W-1:0] i;
  } bdg_symbol_t;

  typedef logic signed [LLR_W-1:0] bdg_llr_t;

  // Loop gain: mant x 2^-shift
  typedef struct packed {
    logic [15:0] mant;
    logic [5:0]  shift;
  } bdg_gain_t;

  // ---------------------------------------------------------------------------
  // Receive profile
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [11:0]                              cic_ratio;
    logic [5:0]                               cic_shift;
    logic [15:0]                              cic_gain;
    logic                                     hb_enable;
    logic [11:0]                              agc_target;
    logic [3:0]                               agc_shift;
    logic                                     agc_hold;
    logic [FIR_HALF_TAPS-1:0][FIR_COEF_W-1:0] fir_taps;
  } bdg_fe_prof_t;

  typedef struct packed {
    logic [PREAMBLE_LEN_W-1:0] preamble_len;
    logic [6:0] seg_len;
    logic [3:0] fft_log2;
    logic [10:0] win_sym;
    logic [9:0] bin_limit;
    logic [15:0] cfar_alpha;
    logic [31:0] freq_scale;
  } bdg_acq_prof_t;

  typedef struct packed {
    bdg_gain_t kp;
    bdg_gain_t ki;
  } bdg_tim_prof_t;

  typedef struct packed {
    bdg_gain_t  pre_k1;
    bdg_gain_t  pre_k2;
    bdg_gain_t  pre_k3;
    bdg_gain_t  trk_k1;
    bdg_gain_t  trk_k2;
    bdg_gain_t  trk_k3;
    logic       dd_mode;
    logic [7:0] lock_threshold;
  } bdg_pll_prof_t;

  typedef struct packed {
    logic [3:0] m2m4_log2;
    logic [7:0] llr_scale;
  } bdg_dmp_prof_t;

  typedef enum logic {
    CARRIER_PSK = 1'b0,
    CARRIER_PM  = 1'b1
  } bdg_carrier_e;

  // Carrier mode; sc_cycles is N, the subcarrier cycles per symbol (PM only)
  typedef struct packed {
    bdg_carrier_e           mode;
    logic [SC_CYCLES_W-1:0] sc_cycles;
  } bdg_carrier_prof_t;

  // Combiner source of a receive profile; 3 is invalid
  typedef enum logic [1:0] {
    CMB_SOURCE_A   = 2'd0,
    CMB_SOURCE_B   = 2'd1,
    CMB_SOURCE_SUM = 2'd2
  } bdg_cmb_source_e;

  // Combiner part of a profile, latched with the front-end settings at start
  typedef struct packed {
    bdg_cmb_source_e        source;
    logic [CMB_DECIM_W-1:0] decim;
    logic [CMB_SCALE_W-1:0] freq_scale;
  } bdg_cmb_prof_t;

  // Combiner settings from the register file
  typedef struct packed {
    logic                  enable;
    logic [CMB_DREF_W-1:0] d_ref;
    logic [3:0]            ks_log2;
    logic [3:0]            kb_log2;
    bdg_gain_t             phase_kp;
    bdg_gain_t             phase_ki;
    bdg_gain_t             delay_k;
    bdg_gain_t             freq_k;
    logic [15:0]           lock_mag;
    logic [15:0]           lock_phase;
    logic [7:0]            lock_count;
    logic [7:0]            unlock_count;
    logic [15:0]           w_a;
    logic [15:0]           w_b;
  } bdg_cmb_cfg_t;

  // Delay and fringe model, loaded as one set
  typedef struct packed {
    logic signed [CMB_TAU_W-1:0]  tau0;
    logic signed [CMB_RATE_W-1:0] tau_rate;
    logic [CMB_THETA_W-1:0]       theta0;
    logic signed [CMB_RATE_W-1:0] fringe;
    logic [TIME_W-1:0]            t0;
  } bdg_cmb_model_t;

  // Combiner state for the register file
  typedef struct packed {
    logic                         aligned;
    logic                         locked;
    logic signed [CMB_TAU_W-1:0]  tau;
    logic [CMB_THETA_W-1:0]       theta;
    logic signed [CMB_RATE_W-1:0] freq_corr;
    logic signed [31:0]           r0_i;
    logic signed [31:0]           r0_q;
    logic [31:0]                  power_a;
    logic [31:0]                  power_b;
    logic [31:0]                  blocks;
  } bdg_cmb_status_t;

  // Combiner events, one clock each
  typedef struct packed {
    logic align_err;
    logic delay_err;
    logic lock;
    logic unlock;
    logic fallback;
  } bdg_cmb_evt_t;

  // Per-window combiner result for the status record
  typedef struct packed {
    logic                        enabled;
    bdg_cmb_source_e             source;
    logic                        locked;
    logic                        aligned;
    logic                        fallback;
    logic                        align_err;
    logic                        delay_err;
    logic signed [CMB_TAU_W-1:0] tau;
    logic [CMB_THETA_W-1:0]      theta;
  } bdg_cmb_rec_t;

  // The part of a profile that travels with the burst
  typedef struct packed {
    bdg_acq_prof_t acq;
    bdg_tim_prof_t tim;
    bdg_pll_prof_t pll;
    bdg_dmp_prof_t dmp;
    bdg_carrier_prof_t carrier;
    logic [31:0] sample_period;
  } bdg_rx_prof_t;

  // ---------------------------------------------------------------------------
  // Modcod table entry
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    valid;
    logic                    qpsk;
    logic [CW_INDEX_W-1:0]   codewords;
    logic [LIFT_W-1:0]       lift_m;
    logic [COLS_W-1:0]       cols;
    logic [ROWS_W-1:0]       rows;
    logic [COLS_W-1:0]       info_cols;
    logic [MAX_COLS_FMT-1:0] punct_mask;
    logic [CODE_ADDR_W-1:0]  code_base;
    logic [CODE_LEN_W-1:0]   code_len;
  } bdg_modcod_t;

  // Code table word: one circulant
  typedef struct packed {
    logic                   layer_end;
    logic [COLS_W-1:0]      col;
    logic [SHIFT_DIV_W-1:0] shift_div;
    logic [SHIFT_MOD_W-1:0] shift_mod;
  } bdg_circ_t;

  // ---------------------------------------------------------------------------
  // Burst descriptor
  // ---------------------------------------------------------------------------

  typedef enum logic {
    DESC_START = 1'b0,
    DESC_END   = 1'b1
  } bdg_desc_kind_e;

  typedef struct packed {
    logic pm_qpsk;
    logic missed;
    logic config_err;
    logic win_cut;
    logic overrun;
    logic no_detect;
    logic empty_entry;
    logic truncated;
    logic slip;
  } bdg_flags_t;

  typedef struct packed {
    logic                    detect;
    logic [RING_INDEX_W-1:0] index;
    logic [7:0]              index_frac;
    logic signed [31:0]      freq;
    logic [15:0]             phase;
    logic [15:0]             amplitude;
    logic [31:0]             peak;
    logic [31:0]             noise;
    logic [PEAK_BIN_W-1:0]   peak_bin;
    logic [PEAK_HYP_W-1:0]   peak_hyp;
    logic [TIME_W-1:0]       arrival_time;
  } bdg_acq_res_t;

  typedef struct packed {
    logic [31:0]        overrun_count;
    logic signed [31:0] tim_rate;
    logic               locked;
    logic [SLIPS_W-1:0] slips;
    logic signed [31:0] pll_freq;
    logic [15:0]        snr_pre;
    logic [15:0]        snr_pay;
    logic [15:0]        hdr_margin;
  } bdg_res_t;

  typedef struct packed {
    bdg_desc_kind_e          kind;
    logic [BURST_ID_W-1:0]   burst_id;
    logic [ENTRY_W-1:0]      entry;
    logic [PROFILE_W-1:0]    profile;
    logic                    page;
    logic [TIME_W-1:0]       win_time;
    logic                    skip;
    bdg_flags_t              flags;
    bdg_rx_prof_t            prof;
    bdg_acq_res_t            acq;
    logic [MODCOD_IDX_W-1:0] modcod_index;
    bdg_modcod_t             modcod;
    bdg_res_t                res;
  } bdg_desc_t;

  // ---------------------------------------------------------------------------
  // Bank tokens
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    TOK_START = 2'd0,
    TOK_CW    = 2'd1,
    TOK_END   = 2'd2
  } bdg_tok_kind_e;

  typedef struct packed {
    logic [BANK_ID_W-1:0]    bank;
    logic [CW_INDEX_W-1:0]   cw_index;
    logic                    truncated;
    logic [ITERATIONS_W-1:0] iterations;
    logic                    parity_ok;
  } bdg_cw_t;

  typedef enum logic [2:0] {
    BANK_FREE     = 3'd0,
    BANK_FILLING  = 3'd1,
    BANK_FULL     = 3'd2,
    BANK_DECODING = 3'd3,
    BANK_DECODED  = 3'd4,
    BANK_DRAINING = 3'd5
  } bdg_bank_state_e;

  // ---------------------------------------------------------------------------
  // Global configuration from registers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [PRE_LFSR_W-1:0] pre_poly;
    logic [PRE_LFSR_W-1:0] pre_seed;
    logic [UW_SYMBOLS-1:0] unique_word;
    logic [DERAND_POLY_W-1:0] derand_poly;
    logic [DERAND_POLY_W-1:0] derand_seed;
    logic [ITERATIONS_W-1:0] iter_cap;
    logic [NORM_W-1:0] norm;
  } bdg_cfg_t;

  typedef enum logic {
    RING_FRAME  = 1'b0,
    RING_STATUS = 1'b1
  } bdg_ring_e;

  // ---------------------------------------------------------------------------
  // Record headers. A packed struct lists its top bits first, so every header
  // struct below starts with its last field and its last word
  // ---------------------------------------------------------------------------

  localparam int REC_WORD_W = 32;
  localparam int REC_BYTES_W = 16;
  localparam int FRAME_SEQ_W = 32;
  localparam int STATUS_SEQ_W = 16;
  localparam int INDEX_FRAC_W = 8;

  // Word 0x00 of both kinds
  typedef struct packed {
    logic [REC_TYPE_W-1:0]   rec_type;
    logic [1:0]              reserved_hi;
    logic [MODCOD_IDX_W-1:0] modcod_index;
    logic                    reserved_lo;
    logic                    page;
    logic [PROFILE_W-1:0]    profile;
    logic [ENTRY_W-1:0]      entry;
    logic [BURST_ID_W-1:0]   burst_id;
  } bdg_rec_id_t;

  // Frame record word 0x04
  typedef struct packed {
    logic [REC_WORD_W-ITERATIONS_W-2*CW_INDEX_W-5:0] reserved;
    logic [ITERATIONS_W-1:0]                         iterations;
    logic                                            overrun;
    logic                                            truncated;
    logic                                            parity_ok;
    logic                                            crc_ok;
    logic [CW_INDEX_W-1:0]                           codewords;
    logic [CW_INDEX_W-1:0]                           cw_index;
  } bdg_frame_info_t;

  typedef struct packed {
    logic [TIME_W-1:0]      arrival_time;
    logic [31:0]            crc_computed;
    logic [31:0]            crc_received;
    logic [FRAME_SEQ_W-1:0] frame_seq;
    logic [REC_BYTES_W-1:0] record_bytes;
    logic [REC_BYTES_W-1:0] payload_bytes;
    bdg_frame_info_t        info;
    bdg_rec_id_t            id;
  } bdg_frame_header_t;

  // Status record word 0x04: the burst's flags and its frame counts
  typedef struct packed {
    logic [REC_WORD_W-3*CW_INDEX_W-14:0] reserved;
    logic                                cmb_words;
    bdg_carrier_e                        carrier;
    logic                                pm_qpsk;
    logic [CW_INDEX_W-1:0]               frames_parity_ok;
    logic [CW_INDEX_W-1:0]               frames_crc_ok;
    logic [CW_INDEX_W-1:0]               frames;
    logic                                locked;
    logic                                detect;
    logic                                slip;
    logic                                truncated;
    logic                                empty_entry;
    logic                                no_detect;
    logic                                overrun;
    logic                                win_cut;
    logic                                config_err;
    logic                                missed;
  } bdg_status_info_t;

  // Status record word 0x24
  typedef struct packed {
    logic [SLIPS_W-1:0]                                  slips;
    logic [REC_WORD_W-SLIPS_W-PEAK_HYP_W-PEAK_BIN_W-1:0] reserved;
    logic [PEAK_HYP_W-1:0]                               peak_hyp;
    logic [PEAK_BIN_W-1:0]                               peak_bin;
  } bdg_status_peak_t;

  // Status record word 0x28
  typedef struct packed {
    logic [INDEX_FRAC_W-1:0]                         index_frac;
    logic [REC_WORD_W-INDEX_FRAC_W-RING_INDEX_W-1:0] reserved;
    logic [RING_INDEX_W-1:0]                         index;
  } bdg_status_index_t;

  typedef struct packed {
    logic signed [31:0]      tim_rate;
    logic signed [31:0]      pll_freq;
    logic [15:0]             snr_pay;
    logic [15:0]             snr_pre;
    logic [15:0]             amplitude;
    logic [15:0]             phase;
    logic signed [31:0]      freq;
    bdg_status_index_t       index;
    bdg_status_peak_t        peak_pos;
    logic [31:0]             noise;
    logic [31:0]             peak;
    logic [31:0]             arrival_offset;
    logic [TIME_W-1:0]       win_time;
    logic [31:0]             overrun_count;
    logic [15:0]             hdr_margin;
    logic [STATUS_SEQ_W-1:0] status_seq;
    bdg_status_info_t        info;
    bdg_rec_id_t             id;
  } bdg_status_record_t;

  // Status record words 0x40 to 0x4C, present when the window's combiner was enabled
  localparam int STATUS_CMB_BYTES = 16;

  typedef struct packed {
    logic [REC_WORD_W-8:0] reserved;
    logic                  aligned;
    logic                  delay_err;
    logic                  align_err;
    logic                  fallback;
    logic                  locked;
    bdg_cmb_source_e       source;
  } bdg_status_cmb_flags_t;

  typedef struct packed {
    logic [REC_WORD_W-1:0]       reserved;
    logic [CMB_THETA_W-1:0]      theta;
    logic signed [CMB_TAU_W-1:0] tau;
    bdg_status_cmb_flags_t       flags;
  } bdg_status_cmb_t;

  // AXI responses
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0010;
  localparam logic [15:0] REG_PAGE0_INFLIGHT = 16'h0014;
  localparam logic [15:0] REG_PAGE1_INFLIGHT = 16'h0018;
  localparam logic [15:0] REG_TIME_LO = 16'h0020;
  localparam logic [15:0] REG_TIME_HI = 16'h0024;
  localparam logic [15:0] REG_PPS_LOAD_LO = 16'h0028;
  localparam logic [15:0] REG_PPS_LOAD_HI = 16'h002C;
  localparam logic [15:0] REG_PPS_CTRL = 16'h0030;
  localparam logic [15:0] REG_PPS_LAST_LO = 16'h0034;
  localparam logic [15:0] REG_PPS_LAST_HI = 16'h0038;
  localparam logic [15:0] REG_PRE_POLY = 16'h0040;
  localparam logic [15:0] REG_PRE_SEED = 16'h0044;
  localparam logic [15:0] REG_UW_LO = 16'h0048;
  localparam logic [15:0] REG_UW_HI = 16'h004C;
  localparam logic [15:0] REG_DERAND_POLY = 16'h0050;
  localparam logic [15:0] REG_DERAND_SEED = 16'h0054;
  localparam logic [15:0] REG_DEC_CTRL = 16'h0058;
  localparam logic [15:0] REG_SCHED_PROD = 16'h0060;
  localparam logic [15:0] REG_SCHED_CONS = 16'h0064;

  // Counters, read-only, cleared by rst_n only
  localparam logic [15:0] REG_CNT_OPENED = 16'h0080;
  localparam logic [15:0] REG_CNT_MISSED = 16'h0084;
  localparam logic [15:0] REG_CNT_DETECTED = 16'h0088;
  localparam logic [15:0] REG_CNT_FRAMES = 16'h008C;
  localparam logic [15:0] REG_CNT_CRC_FAIL = 16'h0090;
  localparam logic [15:0] REG_CNT_PARITY_FAIL = 16'h0094;
  localparam logic [15:0] REG_CNT_OVERRUN = 16'h0098;
  localparam logic [15:0] REG_CNT_DROPPED = 16'h009C;
  localparam logic [15:0] REG_CNT_STATUS = 16'h00A0;

  // DMA rings
  localparam logic [15:0] REG_FR_BASE_LO = 16'h0100;
  localparam logic [15:0] REG_FR_BASE_HI = 16'h0104;
  localparam logic [15:0] REG_FR_SIZE = 16'h0108;
  localparam logic [15:0] REG_FR_TAIL = 16'h010C;
  localparam logic [15:0] REG_FR_HEAD = 16'h0110;
  localparam logic [15:0] REG_ST_BASE_LO = 16'h0120;
  localparam logic [15:0] REG_ST_BASE_HI = 16'h0124;
  localparam logic [15:0] REG_ST_SIZE = 16'h0128;
  localparam logic [15:0] REG_ST_TAIL = 16'h012C;
  localparam logic [15:0] REG_ST_HEAD = 16'h0130;
  localparam logic [15:0] REG_DMA_ERR = 16'h0140;
  localparam logic [15:0] REG_DMA_ERR_ADDR_LO = 16'h0144;
  localparam logic [15:0] REG_DMA_ERR_ADDR_HI = 16'h0148;

  // Combiner
  localparam logic [15:0] REG_CMB_CTRL = 16'h0200;
  localparam logic [15:0] REG_CMB_DREF = 16'h0204;
  localparam logic [15:0] REG_CMB_WIN_DELAY = 16'h0208;
  localparam logic [15:0] REG_CMB_BLOCK = 16'h020C;
  localparam logic [15:0] REG_CMB_PHASE_KP = 16'h0210;
  localparam logic [15:0] REG_CMB_PHASE_KI = 16'h0214;
  localparam logic [15:0] REG_CMB_DELAY_K = 16'h0218;
  localparam logic [15:0] REG_CMB_FREQ_K = 16'h021C;
  localparam logic [15:0] REG_CMB_LOCK = 16'h0220;
  localparam logic [15:0] REG_CMB_LOCK_COUNT = 16'h0224;
  localparam logic [15:0] REG_CMB_WEIGHTS = 16'h0228;
  localparam logic [15:0] REG_CMB_TAU0 = 16'h0230;
  localparam logic [15:0] REG_CMB_TAU_RATE = 16'h0234;
  localparam logic [15:0] REG_CMB_THETA0 = 16'h0238;
  localparam logic [15:0] REG_CMB_FRINGE = 16'h023C;
  localparam logic [15:0] REG_CMB_T0_LO = 16'h0240;
  localparam logic [15:0] REG_CMB_T0_HI = 16'h0244;
  localparam logic [15:0] REG_CMB_STATUS = 16'h0260;
  localparam logic [15:0] REG_CMB_TAU = 16'h0264;
  localparam logic [15:0] REG_CMB_THETA = 16'h0268;
  localparam logic [15:0] REG_CMB_FREQ_CORR = 16'h026C;
  localparam logic [15:0] REG_CMB_R0_I = 16'h0270;
  localparam logic [15:0] REG_CMB_R0_Q = 16'h0274;
  localparam logic [15:0] REG_CMB_POWER_A = 16'h0278;
  localparam logic [15:0] REG_CMB_POWER_B = 16'h027C;
  localparam logic [15:0] REG_CMB_BLOCKS = 16'h0280;

  // Windows
  localparam logic [15:0] REG_SCHED_BASE = 16'h0400;
  localparam int SCHED_STRIDE = 32;
  localparam logic [15:0] REG_PROF_BASE = 16'h0800;
  localparam int PROF_STRIDE = 256;
  localparam logic [15:0] REG_MODCOD_BASE = 16'h1000;
  localparam int MODCOD_STRIDE = 16;
  localparam logic [15:0] REG_CODE_BASE = 16'h4000;

  // Schedule entry word offsets
  localparam int SCHED_START_LO = 'h00;
  localparam int SCHED_START_HI = 'h04;
  localparam int SCHED_LENGTH = 'h08;
  localparam int SCHED_DOPPLER = 'h0C;
  localparam int SCHED_DOPPLER_RATE = 'h10;
  localparam int SCHED_MODE = 'h14;

  // Profile word offsets
  localparam int PROF_FE_CIC = 'h00;
  localparam int PROF_FE_CIC_GAIN = 'h04;
  localparam int PROF_FE_AGC = 'h08;
  localparam int PROF_SAMPLE_PERIOD = 'h0C;
  localparam int PROF_GROUP_DELAY = 'h10;
  localparam int PROF_ACQ_GEOM = 'h14;
  localparam int PROF_ACQ_WIN = 'h18;
  localparam int PROF_ACQ_ALPHA = 'h1C;
  localparam int PROF_ACQ_FREQ_SCALE = 'h20;
  localparam int PROF_TIM_KP = 'h24;
  localparam int PROF_TIM_KI = 'h28;
  localparam int PROF_PLL_PRE_K1 = 'h2C;
  localparam int PROF_PLL_PRE_K2 = 'h30;
  localparam int PROF_PLL_PRE_K3 = 'h34;
  localparam int PROF_PLL_TRK_K1 = 'h38;
  localparam int PROF_PLL_TRK_K2 = 'h3C;
  localparam int PROF_PLL_TRK_K3 = 'h40;
  localparam int PROF_PLL_MODE = 'h44;
  localparam int PROF_DMP = 'h48;
  localparam int PROF_CARRIER = 'h4C;
  localparam int PROF_CMB = 'h50;
  localparam int PROF_FIR_TAPS = 'h80;

  // Interrupt status bits
  localparam int IRQ_STATUS_REC = 0;
  localparam int IRQ_FRAME_REC = 1;
  localparam int IRQ_MISSED = 2;
  localparam int IRQ_OVERRUN = 3;
  localparam int IRQ_DMA_ERROR = 4;
  localparam int IRQ_SCHED_EMPTY = 5;
  localparam int IRQ_PPS = 6;
  localparam int IRQ_RX_RESET_DONE = 7;
  localparam int IRQ_DMA_RESET_DONE = 8;
  localparam int IRQ_WIN_CUT = 9;
  localparam int IRQ_CMB_ALIGN_ERR = 10;
  localparam int IRQ_CMB_DELAY_ERR = 11;
  localparam int IRQ_CMB_LOCK = 12;
  localparam int IRQ_CMB_UNLOCK = 13;
  localparam int IRQ_CMB_FALLBACK = 14;
  localparam int IRQ_BITS = 15;

endpackage
