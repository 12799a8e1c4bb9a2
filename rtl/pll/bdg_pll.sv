// Carrier loop. Symbols are derotated by a third-order NCO whose update for
// symbol k uses the detector output of symbol k-8, so the loop is the same at
// any replay rate. Each unique word is correlated against its pattern, and the
// nearest quarter turn is added to the NCO and to every later symbol. While a
// unique word passes the detector input is held at zero, because a pull-in
// during the word would bias the correlation that measures the slip. The NCO
// adds its low halves in the clock after a symbol is taken and its high halves
// in the next, so a symbol is derotated one clock after it is taken.
module bdg_pll
  import bdg_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          bdg_link_if.dst in_link,
          bdg_link_if.src out_link,
          bdg_hdr_if.pll  hdr,
          bdg_cfg_if.unit cfg
);

  localparam int LOOP_DELAY = 8;
  localparam int ACC_W = 48;
  localparam int ERR_W = 18;
  localparam int GAIN_PRODUCT_W = ERR_W + 17;
  localparam int CORR_W = SYMBOL_W + 7;
  localparam int LEVEL_W = SYMBOL_W + 8;
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_PTR_W = 4;
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_PTR_W = 3;
  localparam int PRE_W = 14;
  localparam int PAY_W = 16;
  localparam int HALF_W = ACC_W / 2;
  localparam int DEROT_LATENCY = 5;

  // Queue and FIFO pointers wrap on their own
  if (QUEUE_DEPTH != (1 << QUEUE_PTR_W)) begin : g_queue_depth_check
    $fatal(1, "bdg_pll: error queue depth %0d is not 2**%0d", QUEUE_DEPTH, QUEUE_PTR_W);
  end
  if (FIFO_DEPTH != (1 << FIFO_PTR_W)) begin : g_fifo_depth_check
    $fatal(1, "bdg_pll: output FIFO depth %0d is not 2**%0d", FIFO_DEPTH, FIFO_PTR_W);
  end

  typedef enum logic [1:0] {
    KIND_PRE,
    KIND_HDR,
    KIND_UW,
    KIND_PAY
  } kind_e;

  typedef enum logic [3:0] {
    IDLE,
    START_OUT,
    RUN,
    WAIT_HDR,
    TRACK,
    DROP,
    DRAIN,
    END_OUT,
    SKIP_WAIT,
    SKIP_END
  } state_e;

  // Side information that travels with a symbol
  typedef struct packed {
    kind_e      kind;
    logic       known;
    logic       pre_gain;
    logic       qpsk;
    logic [1:0] tag;
    logic       corr_first;
    logic       corr_last;
    logic       corr_uw;
  } side_t;

  state_e state;
  bdg_desc_t start_desc;
  bdg_desc_t end_desc;
  logic end_seen;
  logic [BURST_ID_W-1:0] burst_id;

  bdg_symbol_t in_symbol;
  assign in_symbol = $bits(bdg_symbol_t)'(in_link.data);

  // ---------------------------------------------------------------------------
  // Burst layout
  // ---------------------------------------------------------------------------

  logic [PRE_W-1:0] preamble_len;
  logic [PRE_W-1:0] pre_count;
  logic [7:0] hdr_count;
  logic [23:0] lfsr;
  logic [CW_INDEX_W-1:0] cw_left;
  logic [6:0] uw_left;
  logic [PAY_W-1:0] pay_left;
  logic [PAY_W-1:0] pay_symbols;
  logic burst_qpsk;
  logic dd_mode;
  assign preamble_len = start_desc.prof.acq.preamble_len;
  assign dd_mode = start_desc.prof.pll.dd_mode;

  // ---------------------------------------------------------------------------
  // NCO and loop filter
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    UPD_READY,
    UPD_LOW,
    UPD_HIGH
  } upd_state_e;

  upd_state_e upd_state;
  logic [ACC_W-1:0] theta;
  logic signed [ACC_W-1:0] freq;
  logic signed [ACC_W-1:0] rate;
  logic [1:0] nco_quarters;
  logic [3:0] accepted;

  // Carries and high term halves between the two NCO clocks
  logic [1:0] carry_theta;
  logic [1:0] carry_freq;
  logic carry_rate;
  logic [HALF_W-1:0] high_term1;
  logic [HALF_W-1:0] high_term2;
  logic [HALF_W-1:0] high_term3;

  // Loop error queue: unshifted gain products of each symbol, in order
  typedef struct packed {
    logic signed [GAIN_PRODUCT_W-1:0] product1;
    logic signed [GAIN_PRODUCT_W-1:0] product2;
    logic signed [GAIN_PRODUCT_W-1:0] product3;
    logic [5:0]                       shift1;
    logic [5:0]                       shift2;
    logic [5:0]                       shift3;
    logic [1:0]                       rot;
  } loop_err_t;

  loop_err_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr;
  logic [QUEUE_PTR_W-1:0] queue_rd;
  logic [QUEUE_PTR_W:0] queue_count;
  logic queue_push;
  logic queue_pop;
  loop_err_t queue_in;
  loop_err_t load_error;

  // Head of the queue as NCO terms, the unique-word rotation folded into term1
  logic head_valid;
  logic head_free;
  logic head_load;
  logic [ACC_W-1:0] head_term1;
  logic [ACC_W-1:0] head_term2;
  logic [ACC_W-1:0] head_term3;
  logic [1:0] head_rot;

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------

  logic [FIFO_PTR_W:0] fifo_count;
  logic [3:0] inflight;
  logic room;
  assign room = (32'(fifo_count) + 32'(inflight)) < FIFO_DEPTH;

  logic taking;
  assign taking = (state == RUN) || (state == TRACK);

  logic data_fire;
  logic desc_fire;
  assign data_fire = in_link.valid && in_link.ready;
  assign desc_fire = in_link.desc_valid && in_link.desc_ready;

  always_comb begin
    in_link.ready = 1'b0;
    in_link.desc_ready = 1'b0;
    if (rst_n) begin
      case (state)
        IDLE: in_link.desc_ready = 1'b1;
        RUN, TRACK: begin
          in_link.ready = !end_seen && room && (upd_state == UPD_READY || upd_state == UPD_HIGH);
          in_link.desc_ready = !end_seen;
        end
        WAIT_HDR: in_link.desc_ready = !end_seen;
        DROP: begin
          in_link.ready = !end_seen;
          in_link.desc_ready = !end_seen;
        end
        SKIP_WAIT: in_link.desc_ready = 1'b1;
        default: ;
      endcase
    end
  end

  logic accept;
  assign accept = taking && data_fire;

  // Symbol classification at acceptance
  side_t side_in;
  logic  last_header;
  logic  last_payload;
  always_comb begin
    side_in = '0;
    side_in.tag = nco_quarters;
    side_in.qpsk = burst_qpsk;
    if (state == RUN && pre_count != preamble_len) begin
      side_in.kind = KIND_PRE;
      side_in.known = lfsr[0];
      side_in.pre_gain = 1'b1;
      side_in.corr_first = (pre_count == preamble_len - PRE_W'(UW_SYMBOLS));
      side_in.corr_last = (pre_count == preamble_len - PRE_W'(1));
      side_in.qpsk = 1'b0;
    end else if (state == RUN) begin
      side_in.kind = KIND_HDR;
      side_in.qpsk = 1'b0;
    end else if (uw_left != '0) begin
      side_in.kind = KIND_UW;
      side_in.known = cfg.cfg.unique_word[6'(7'(UW_SYMBOLS)-uw_left)];
      side_in.corr_first = (uw_left == 7'(UW_SYMBOLS));
      side_in.corr_last = (uw_left == 7'd1);
      side_in.corr_uw = 1'b1;
    end else begin
      side_in.kind = KIND_PAY;
    end
  end
  assign last_header = (state == RUN) && (pre_count == preamble_len)
      && (hdr_count == 8'(HEADER_SYMBOLS - 1));
  assign last_payload = (state == TRACK) && (uw_left == '0) && (pay_left == PAY_W'(1))
      && (cw_left == CW_INDEX_W'(1));

  // ---------------------------------------------------------------------------
  // Derotation
  // ---------------------------------------------------------------------------

  logic [9:0] phase_index;
  assign phase_index = 10'((theta[ACC_W-1:ACC_W-11] + 11'd1) >> 1);

  logic z_valid;
  logic signed [SYMBOL_W-1:0] z_i;
  logic signed [SYMBOL_W-1:0] z_q;
  side_t side_pipe[DEROT_LATENCY];
  side_t z_side;
  assign z_side = side_pipe[DEROT_LATENCY-1];

  // The high half of the phase is final one clock after the symbol is taken
  logic taken_valid;
  bdg_symbol_t taken_symbol;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid  <= 1'b0;
      taken_symbol <= '0;
    end else begin
      taken_valid  <= accept;
      taken_symbol <= in_symbol;
    end
  end

  bdg_pll_derot u_derot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (taken_valid),
      .phase    (phase_index),
      .in_symbol(taken_symbol),
      .out_valid(z_valid),
      .out_i    (z_i),
      .out_q    (z_q)
  );

  // ---------------------------------------------------------------------------
  // Correlator, ambiguity and lock decisions
  // ---------------------------------------------------------------------------

  logic signed [CORR_W-1:0] corr_i;
  logic signed [CORR_W-1:0] corr_q;
  logic [LEVEL_W-1:0] level;
  logic decide;
  logic decide_uw;
  logic decide_qpsk;
  logic [1:0] rot_now;
  logic [1:0] measured;
  logic [7:0] slips;
  logic lock_pending;
  logic lock_sum;
  logic [LEVEL_W/2+7:0] lock_high;
  logic [LEVEL_W/2+7:0] lock_low;
  logic signed [CORR_W-1:0] lock_proj;
  logic [LEVEL_W+7:0] lock_limit;
  logic signed [CORR_W-1:0] lock_value;
  logic locked;

  logic signed [SYMBOL_W:0] z_i_signed;
  logic signed [SYMBOL_W:0] z_q_signed;
  logic [SYMBOL_W:0] z_abs_sum;
  assign z_i_signed = z_side.known ? -(SYMBOL_W + 1)'(z_i) : (SYMBOL_W + 1)'(z_i);
  assign z_q_signed = z_side.known ? -(SYMBOL_W + 1)'(z_q) : (SYMBOL_W + 1)'(z_q);
  assign z_abs_sum = (z_i[SYMBOL_W-1] ? (SYMBOL_W + 1)'(-(SYMBOL_W + 1)'(z_i)) : (SYMBOL_W + 1)'(z_i))
      + (z_q[SYMBOL_W-1] ? (SYMBOL_W + 1)'(-(SYMBOL_W + 1)'(z_q)) : (SYMBOL_W + 1)'(z_q));

  logic [CORR_W-1:0] mag_i;
  logic [CORR_W-1:0] mag_q;
  assign mag_i = corr_i[CORR_W-1] ? CORR_W'(-corr_i) : CORR_W'(corr_i);
  assign mag_q = corr_q[CORR_W-1] ? CORR_W'(-corr_q) : CORR_W'(corr_q);

  always_comb begin
    rot_now   = 2'd0;
    lock_proj = corr_i;
    if (decide_uw) begin
      if (!decide_qpsk || mag_i >= mag_q) begin
        rot_now   = corr_i[CORR_W-1] ? 2'd2 : 2'd0;
        lock_proj = corr_i[CORR_W-1] ? -corr_i : corr_i;
      end else begin
        rot_now   = corr_q[CORR_W-1] ? 2'd3 : 2'd1;
        lock_proj = corr_q[CORR_W-1] ? -corr_q : corr_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase detector and gain terms
  // ---------------------------------------------------------------------------

  localparam int PARTIAL_W = SYMBOL_W + 9;
  localparam int DIFF_W = 2 * SYMBOL_W + 1;
  localparam int GAIN_PARTIAL_W = ERR_W + 9;

  // Signed high and unsigned low bytes of a multiplier
  function automatic logic signed [8:0] low_byte(logic [7:0] value);
    return $signed({1'b0, value});
  endfunction

  logic d4_valid;
  side_t d4_side;
  logic signed [PARTIAL_W-1:0] d4_ii_high;
  logic signed [PARTIAL_W-1:0] d4_ii_low;
  logic signed [PARTIAL_W-1:0] d4_qq_high;
  logic signed [PARTIAL_W-1:0] d4_qq_low;
  logic signed [PARTIAL_W-1:0] d4_iq_high;
  logic signed [PARTIAL_W-1:0] d4_iq_low;
  logic signed [ERR_W-1:0] d4_da;
  logic signed [ERR_W-1:0] d4_dd_bpsk;
  logic signed [ERR_W-1:0] d4_dd_qpsk;

  logic d5_valid;
  side_t d5_side;
  logic [1:0] d5_rot;
  logic signed [2*SYMBOL_W-1:0] d5_iq;
  logic signed [DIFF_W-1:0] d5_diff;
  logic signed [ERR_W-1:0] d5_da;
  logic signed [ERR_W-1:0] d5_dd_bpsk;
  logic signed [ERR_W-1:0] d5_dd_qpsk;

  logic d6_valid;
  side_t d6_side;
  logic [1:0] d6_rot;
  logic signed [ERR_W-1:0] d6_da;
  logic signed [ERR_W-1:0] d6_dd_bpsk;
  logic signed [ERR_W-1:0] d6_dd_qpsk;
  logic signed [ERR_W:0] d6_costas_bpsk;
  logic signed [ERR_W+11:0] d6_qpsk_high;
  logic signed [ERR_W+11:0] d6_qpsk_low;

  logic d7_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The side record is carried whole to keep the stages alike
  side_t d7_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] d7_rot;
  logic signed [ERR_W-1:0] d7_da;
  logic signed [ERR_W-1:0] d7_dd_bpsk;
  logic signed [ERR_W-1:0] d7_dd_qpsk;
  logic signed [ERR_W:0] d7_costas_bpsk;
  logic signed [2*ERR_W+1:0] d7_costas_qpsk;

  logic d8_valid;
  logic d8_pre_gain;
  logic [1:0] d8_rot;
  logic signed [ERR_W-1:0] d8_error;

  logic d9_valid;
  logic [1:0] d9_rot;
  logic signed [GAIN_PARTIAL_W-1:0] d9_high[3];
  logic signed [GAIN_PARTIAL_W-1:0] d9_low[3];
  logic [5:0] d9_shift[3];

  logic d10_valid;
  loop_err_t d10_error;

  logic detector_busy;
  assign detector_busy = d4_valid || d5_valid || d6_valid || d7_valid || d8_valid || d9_valid
      || d10_valid;

  function automatic logic signed [ERR_W-1:0] sat_error(logic signed [2*ERR_W+1:0] value);
    if (value > (2 * ERR_W + 2)'(131071)) return 18'sd131071;
    if (value < -(2 * ERR_W + 2)'(131071)) return -18'sd131071;
    return ERR_W'(value);
  endfunction

  logic signed [SYMBOL_W+1:0] p1;
  logic signed [SYMBOL_W+2:0] p2;
  assign p1 = (SYMBOL_W + 2)'(d5_iq >>> 14);
  assign p2 = (SYMBOL_W + 3)'(d5_diff >>> 14);

  logic signed [2*ERR_W+1:0] error_select;
  always_comb begin
    error_select = '0;
    case (d7_side.kind)
      KIND_PRE: error_select = (2 * ERR_W + 2)'(d7_da);
      KIND_UW:  error_select = '0;
      default: begin
        if (d7_side.qpsk) begin
          if (dd_mode) error_select = (2 * ERR_W + 2)'(d7_dd_qpsk);
          else error_select = -(d7_costas_qpsk >>> 14);
        end else begin
          if (dd_mode) error_select = (2 * ERR_W + 2)'(d7_dd_bpsk);
          else error_select = (2 * ERR_W + 2)'(d7_costas_bpsk);
        end
      end
    endcase
  end

  bdg_gain_t gain_set[3];
  always_comb begin
    if (d8_pre_gain) begin
      gain_set[0] = start_desc.prof.pll.pre_k1;
      gain_set[1] = start_desc.prof.pll.pre_k2;
      gain_set[2] = start_desc.prof.pll.pre_k3;
    end else begin
      gain_set[0] = start_desc.prof.pll.trk_k1;
      gain_set[1] = start_desc.prof.pll.trk_k2;
      gain_set[2] = start_desc.prof.pll.trk_k3;
    end
  end

  assign queue_in   = d10_error;
  assign queue_push = d10_valid && !(head_free && queue_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < DEROT_LATENCY; p++) side_pipe[p] <= '0;
      d4_valid <= 1'b0;
      d4_side <= '0;
      d4_ii_high <= '0;
      d4_ii_low <= '0;
      d4_qq_high <= '0;
      d4_qq_low <= '0;
      d4_iq_high <= '0;
      d4_iq_low <= '0;
      d4_da <= '0;
      d4_dd_bpsk <= '0;
      d4_dd_qpsk <= '0;
      d5_valid <= 1'b0;
      d5_side <= '0;
      d5_rot <= '0;
      d5_iq <= '0;
      d5_diff <= '0;
      d5_da <= '0;
      d5_dd_bpsk <= '0;
      d5_dd_qpsk <= '0;
      d6_valid <= 1'b0;
      d6_side <= '0;
      d6_rot <= '0;
      d6_da <= '0;
      d6_dd_bpsk <= '0;
      d6_dd_qpsk <= '0;
      d6_costas_bpsk <= '0;
      d6_qpsk_high <= '0;
      d6_qpsk_low <= '0;
      d7_valid <= 1'b0;
      d7_side <= '0;
      d7_rot <= '0;
      d7_da <= '0;
      d7_dd_bpsk <= '0;
      d7_dd_qpsk <= '0;
      d7_costas_bpsk <= '0;
      d7_costas_qpsk <= '0;
      d8_valid <= 1'b0;
      d8_pre_gain <= 1'b0;
      d8_rot <= '0;
      d8_error <= '0;
      d9_valid <= 1'b0;
      d9_rot <= '0;
      for (int g = 0; g < 3; g++) begin
        d9_high[g]  <= '0;
        d9_low[g]   <= '0;
        d9_shift[g] <= '0;
      end
      d10_valid <= 1'b0;
      d10_error <= '0;
    end else begin
      side_pipe[0] <= side_in;
      for (int p = 1; p < DEROT_LATENCY; p++) side_pipe[p] <= side_pipe[p-1];

      // Partial products of the squares and the cross product
      d4_valid <= z_valid;
      d4_side <= z_side;
      d4_ii_high <= z_i * $signed(z_i[SYMBOL_W-1:8]);
      d4_ii_low <= z_i * low_byte(z_i[7:0]);
      d4_qq_high <= z_q * $signed(z_q[SYMBOL_W-1:8]);
      d4_qq_low <= z_q * low_byte(z_q[7:0]);
      d4_iq_high <= z_i * $signed(z_q[SYMBOL_W-1:8]);
      d4_iq_low <= z_i * low_byte(z_q[7:0]);
      d4_da <= ERR_W'(z_q_signed);
      d4_dd_bpsk <= z_i[SYMBOL_W-1] ? -ERR_W'(z_q) : ERR_W'(z_q);
      d4_dd_qpsk <= (z_i[SYMBOL_W-1] ? -ERR_W'(z_q) : ERR_W'(z_q))
          - (z_q[SYMBOL_W-1] ? -ERR_W'(z_i) : ERR_W'(z_i));

      // The quarter-turn decision of a unique word lands with its last symbol
      d5_valid <= d4_valid;
      d5_side <= d4_side;
      d5_rot <= (d4_side.corr_last && d4_side.corr_uw) ? rot_now : 2'd0;
      d5_iq <= ((2 * SYMBOL_W)'(d4_iq_high) <<< 8) + (2 * SYMBOL_W)'(d4_iq_low);
      d5_diff <= (DIFF_W'(d4_ii_high) <<< 8) + DIFF_W'(d4_ii_low) - (DIFF_W'(d4_qq_high) <<< 8)
          - DIFF_W'(d4_qq_low);
      d5_da <= d4_da;
      d5_dd_bpsk <= d4_dd_bpsk;
      d5_dd_qpsk <= d4_dd_qpsk;

      // Costas terms, the QPSK product in halves
      d6_valid <= d5_valid;
      d6_side <= d5_side;
      d6_rot <= d5_rot;
      d6_da <= d5_da;
      d6_dd_bpsk <= d5_dd_bpsk;
      d6_dd_qpsk <= d5_dd_qpsk;
      d6_costas_bpsk <= (ERR_W + 1)'(d5_iq >>> 14);
      d6_qpsk_high <= p1 * $signed(p2[SYMBOL_W+2:8]);
      d6_qpsk_low <= p1 * low_byte(p2[7:0]);

      d7_valid <= d6_valid;
      d7_side <= d6_side;
      d7_rot <= d6_rot;
      d7_da <= d6_da;
      d7_dd_bpsk <= d6_dd_bpsk;
      d7_dd_qpsk <= d6_dd_qpsk;
      d7_costas_bpsk <= d6_costas_bpsk;
      d7_costas_qpsk <= ((2 * ERR_W + 2)'(d6_qpsk_high) <<< 8) + (2 * ERR_W + 2)'(d6_qpsk_low);

      // Detector output
      d8_valid <= d7_valid;
      d8_pre_gain <= d7_side.pre_gain;
      d8_rot <= d7_rot;
      d8_error <= sat_error(error_select);

      // Gain products in halves of the mantissa
      d9_valid <= d8_valid;
      d9_rot <= d8_rot;
      for (int g = 0; g < 3; g++) begin
        d9_high[g]  <= d8_error * low_byte(gain_set[g].mant[15:8]);
        d9_low[g]   <= d8_error * low_byte(gain_set[g].mant[7:0]);
        d9_shift[g] <= gain_set[g].shift;
      end

      d10_valid <= d9_valid;
      d10_error.product1 <= (GAIN_PRODUCT_W'(d9_high[0]) <<< 8) + GAIN_PRODUCT_W'(d9_low[0]);
      d10_error.product2 <= (GAIN_PRODUCT_W'(d9_high[1]) <<< 8) + GAIN_PRODUCT_W'(d9_low[1]);
      d10_error.product3 <= (GAIN_PRODUCT_W'(d9_high[2]) <<< 8) + GAIN_PRODUCT_W'(d9_low[2]);
      d10_error.shift1 <= d9_shift[0];
      d10_error.shift2 <= d9_shift[1];
      d10_error.shift3 <= d9_shift[2];
      d10_error.rot <= d9_rot;
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer with the ambiguity correction
  // ---------------------------------------------------------------------------

  bdg_symbol_t fifo[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_wr;
  logic [FIFO_PTR_W-1:0] fifo_rd;
  logic fifo_push;
  logic fifo_pop;
  bdg_symbol_t corrected;

  function automatic logic signed [SYMBOL_W-1:0] negate(logic signed [SYMBOL_W-1:0] value);
    return (value == -16'sd32768) ? 16'sd32767 : -value;
  endfunction

  logic [1:0] out_rot;
  always_comb begin
    out_rot = measured - z_side.tag;
    case (out_rot)
      2'd0: begin
        corrected.i = z_i;
        corrected.q = z_q;
      end
      2'd1: begin
        corrected.i = z_q;
        corrected.q = negate(z_i);
      end
      2'd2: begin
        corrected.i = negate(z_i);
        corrected.q = negate(z_q);
      end
      default: begin
        corrected.i = negate(z_q);
        corrected.q = z_i;
      end
    endcase
  end

  assign fifo_push = z_valid;
  assign fifo_pop = out_link.valid && out_link.ready;
  assign out_link.valid = rst_n && (fifo_count != '0);
  assign out_link.data = (out_link.DATA_W)'(fifo[fifo_rd]);
  assign out_link.burst_id = burst_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr <= '0;
      fifo_rd <= '0;
      fifo_count <= '0;
      inflight <= '0;
      for (int i = 0; i < FIFO_DEPTH; i++) fifo[i] <= '0;
    end else begin
      if (fifo_push) begin
        fifo[fifo_wr] <= corrected;
        fifo_wr <= fifo_wr + FIFO_PTR_W'(1);
      end
      if (fifo_pop) fifo_rd <= fifo_rd + FIFO_PTR_W'(1);
      fifo_count <= fifo_count + (FIFO_PTR_W + 1)'(fifo_push) - (FIFO_PTR_W + 1)'(fifo_pop);
      inflight   <= inflight + 4'(accept) - 4'(fifo_push);
    end
  end

  // ---------------------------------------------------------------------------
  // Loop error queue and NCO update
  // ---------------------------------------------------------------------------

  logic need_error;
  logic low_step;
  assign need_error = (accepted == 4'(LOOP_DELAY));
  assign low_step   = (upd_state == UPD_LOW) && (!need_error || head_valid);
  assign head_free  = !head_valid || (low_step && need_error);
  assign queue_pop  = head_free && (queue_count != '0);
  assign head_load  = head_free && ((queue_count != '0) || d10_valid);
  assign load_error = (queue_count != '0) ? queue[queue_rd] : d10_error;

  function automatic logic [ACC_W-1:0] gain_term(logic signed [GAIN_PRODUCT_W-1:0] product,
                                                 logic [5:0] shift);
    /* verilator lint_off UNUSEDSIGNAL */
    // The accumulators wrap, so the bits above them are dropped
    logic signed [GAIN_PRODUCT_W+15:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    wide = ((GAIN_PRODUCT_W + 16)'(product) <<< 16) >>> shift;
    return ACC_W'(wide);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) queue[i] <= '0;
      head_valid <= 1'b0;
      head_term1 <= '0;
      head_term2 <= '0;
      head_term3 <= '0;
      head_rot   <= '0;
    end else if (state == IDLE) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      head_valid <= 1'b0;
    end else begin
      if (queue_push) begin
        queue[queue_wr] <= queue_in;
        queue_wr <= queue_wr + QUEUE_PTR_W'(1);
      end
      if (queue_pop) begin
        queue_rd <= queue_rd + QUEUE_PTR_W'(1);
      end
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(queue_push) - (QUEUE_PTR_W + 1)'(queue_pop);

      if (head_free) head_valid <= head_load;
      if (head_load) begin
        head_term1 <= gain_term(
            load_error.product1, load_error.shift1
        ) + (ACC_W'(load_error.rot) << (ACC_W - 2));
        head_term2 <= gain_term(load_error.product2, load_error.shift2);
        head_term3 <= gain_term(load_error.product3, load_error.shift3);
        head_rot <= load_error.rot;
      end
    end
  end

  // Terms of this update, zero for the first symbols of a burst
  logic [ACC_W-1:0] term1;
  logic [ACC_W-1:0] term2;
  logic [ACC_W-1:0] term3;
  logic [1:0] term_rot;
  assign term1 = need_error ? head_term1 : '0;
  assign term2 = need_error ? head_term2 : '0;
  assign term3 = need_error ? head_term3 : '0;
  assign term_rot = need_error ? head_rot : 2'd0;

  logic [HALF_W+1:0] low_theta;
  logic [HALF_W+1:0] low_freq;
  logic [  HALF_W:0] low_rate;
  assign low_theta = (HALF_W + 2)'(theta[HALF_W-1:0]) + (HALF_W + 2)'(freq[HALF_W-1:0])
      + (HALF_W + 2)'(term1[HALF_W-1:0]);
  assign low_freq = (HALF_W + 2)'(freq[HALF_W-1:0]) + (HALF_W + 2)'(rate[HALF_W-1:0])
      + (HALF_W + 2)'(term2[HALF_W-1:0]);
  assign low_rate = (HALF_W + 1)'(rate[HALF_W-1:0]) + (HALF_W + 1)'(term3[HALF_W-1:0]);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      start_desc <= '0;
      end_desc <= '0;
      end_seen <= 1'b0;
      burst_id <= '0;
      pre_count <= '0;
      hdr_count <= '0;
      lfsr <= '0;
      cw_left <= '0;
      uw_left <= '0;
      pay_left <= '0;
      pay_symbols <= '0;
      burst_qpsk <= 1'b0;
      upd_state <= UPD_READY;
      theta <= '0;
      freq <= '0;
      rate <= '0;
      carry_theta <= '0;
      carry_freq <= '0;
      carry_rate <= 1'b0;
      high_term1 <= '0;
      high_term2 <= '0;
      high_term3 <= '0;
      nco_quarters <= '0;
      accepted <= '0;
      corr_i <= '0;
      corr_q <= '0;
      level <= '0;
      decide <= 1'b0;
      decide_uw <= 1'b0;
      decide_qpsk <= 1'b0;
      measured <= '0;
      slips <= '0;
      lock_pending <= 1'b0;
      lock_sum <= 1'b0;
      lock_high <= '0;
      lock_low <= '0;
      lock_limit <= '0;
      lock_value <= '0;
      locked <= 1'b0;
    end else begin
      if (desc_fire && state != IDLE && state != SKIP_WAIT) begin
        end_seen <= 1'b1;
        end_desc <= in_link.desc;
      end

      // NCO update between symbols, low halves first
      case (upd_state)
        UPD_LOW: begin
          if (low_step) begin
            theta[HALF_W-1:0] <= low_theta[HALF_W-1:0];
            freq[HALF_W-1:0] <= low_freq[HALF_W-1:0];
            rate[HALF_W-1:0] <= low_rate[HALF_W-1:0];
            carry_theta <= low_theta[HALF_W+1:HALF_W];
            carry_freq <= low_freq[HALF_W+1:HALF_W];
            carry_rate <= low_rate[HALF_W];
            high_term1 <= term1[ACC_W-1:HALF_W];
            high_term2 <= term2[ACC_W-1:HALF_W];
            high_term3 <= term3[ACC_W-1:HALF_W];
            nco_quarters <= nco_quarters + term_rot;
            upd_state <= UPD_HIGH;
          end
        end
        UPD_HIGH: begin
          theta[ACC_W-1:HALF_W] <= theta[ACC_W-1:HALF_W] + freq[ACC_W-1:HALF_W] + high_term1
              + HALF_W'(carry_theta);
          freq[ACC_W-1:HALF_W] <= freq[ACC_W-1:HALF_W] + rate[ACC_W-1:HALF_W] + high_term2
              + HALF_W'(carry_freq);
          rate[ACC_W-1:HALF_W] <= rate[ACC_W-1:HALF_W] + high_term3 + HALF_W'(carry_rate);
          upd_state <= UPD_READY;
        end
        default: ;
      endcase

      // Correlation windows
      if (z_valid && (z_side.corr_first || z_side.corr_uw || z_side.kind == KIND_PRE)) begin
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
      if (decide) begin
        if (decide_uw) begin
          measured <= measured + rot_now;
          if (rot_now != 2'd0 && slips != 8'hFF) slips <= slips + 8'd1;
        end
        lock_high  <= start_desc.prof.pll.lock_threshold * level[LEVEL_W-1:LEVEL_W/2];
        lock_low   <= start_desc.prof.pll.lock_threshold * level[LEVEL_W/2-1:0];
        lock_value <= lock_proj;
      end

      // Lock test: threshold products, their sum, the comparison
      lock_sum <= lock_pending;
      if (lock_pending)
        lock_limit <= ((LEVEL_W + 8)'(lock_high) << (LEVEL_W / 2)) + (LEVEL_W + 8)'(lock_low);
      if (lock_sum) begin
        // A negative projection never passes, the comparison below is unsigned
        locked <= !lock_value[CORR_W-1] && ((32'(lock_value) <<< 8) >= 32'(lock_limit));
      end
      lock_pending <= decide;

      case (state)
        IDLE: begin
          end_seen <= 1'b0;
          if (desc_fire) begin
            start_desc <= in_link.desc;
            burst_id <= in_link.desc.burst_id;
            pre_count <= '0;
            hdr_count <= '0;
            lfsr <= cfg.cfg.pre_seed;
            cw_left <= '0;
            uw_left <= '0;
            pay_left <= '0;
            burst_qpsk <= 1'b0;
            upd_state <= UPD_READY;
            theta <= {in_link.desc.acq.phase, 32'd0};
            freq <= ACC_W'(in_link.desc.acq.freq) <<< 16;
            rate <= '0;
            nco_quarters <= '0;
            accepted <= '0;
            measured <= '0;
            slips <= '0;
            locked <= 1'b0;
            state <= START_OUT;
          end
        end

        START_OUT: begin
          if (out_link.desc_ready) state <= start_desc.skip ? SKIP_WAIT : RUN;
        end

        RUN, TRACK: begin
          if (accept) begin
            upd_state <= UPD_LOW;
            if (accepted != 4'(LOOP_DELAY)) accepted <= accepted + 4'd1;
            if (state == RUN) begin
              if (pre_count != preamble_len) begin
                pre_count <= pre_count + PRE_W'(1);
                lfsr <= (lfsr >> 1) ^ (lfsr[0] ? cfg.cfg.pre_poly : 24'd0);
              end else begin
                hdr_count <= hdr_count + 8'd1;
              end
              if (last_header) state <= WAIT_HDR;
            end else begin
              if (uw_left != '0) begin
                uw_left <= uw_left - 7'd1;
              end else if (pay_left == PAY_W'(1)) begin
                cw_left  <= cw_left - CW_INDEX_W'(1);
                uw_left  <= 7'(UW_SYMBOLS);
                pay_left <= pay_symbols;
              end else begin
                pay_left <= pay_left - PAY_W'(1);
              end
              if (last_payload) state <= DROP;
            end
          end else if (end_seen) begin
            state <= DRAIN;
          end
        end

        WAIT_HDR: begin
          if (hdr.valid) begin
            burst_qpsk <= hdr.qpsk;
            cw_left <= hdr.codewords;
            uw_left <= 7'(UW_SYMBOLS);
            pay_left <= hdr.payload_symbols;
            pay_symbols <= hdr.payload_symbols;
            if (hdr.abort_burst || hdr.codewords == '0) state <= DROP;
            else state <= TRACK;
          end else if (end_seen) begin
            state <= DRAIN;
          end
        end

        DROP: begin
          if (end_seen) state <= DRAIN;
        end

        DRAIN: begin
          if (inflight == '0 && fifo_count == '0 && !z_valid && !decide && !lock_pending && !lock_sum
              && !taken_valid && !detector_busy && upd_state == UPD_READY) begin
            end_desc.res.locked <= locked;
            end_desc.res.slips <= slips;
            end_desc.res.pll_freq <= 32'(freq >>> 16);
            end_desc.flags.slip <= end_desc.flags.slip | (slips != 8'd0);
            state <= END_OUT;
          end
        end

        END_OUT: begin
          if (out_link.desc_ready) state <= IDLE;
        end

        SKIP_WAIT: begin
          if (desc_fire) begin
            end_desc <= in_link.desc;
            state <= SKIP_END;
          end
        end

        SKIP_END: begin
          if (out_link.desc_ready) state <= IDLE;
        end

        default: state <= IDLE;
      endcase
    end
  end

  assign hdr.ready = rst_n && (state == WAIT_HDR);

  always_comb begin
    out_link.desc_valid = 1'b0;
    out_link.desc = start_desc;
    if (rst_n) begin
      case (state)
        START_OUT: out_link.desc_valid = 1'b1;
        END_OUT, SKIP_END: begin
          out_link.desc_valid = 1'b1;
          out_link.desc = end_desc;
        end
        default:   ;
      endcase
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Kept for the checker
  logic unused_hdr;
  assign unused_hdr = ^hdr.burst_id ^ ^in_link.burst_id;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
