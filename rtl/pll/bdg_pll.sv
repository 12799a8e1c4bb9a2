// Carrier loop. Symbols are derotated by a third-order NCO whose update for
// symbol k uses the detector output of symbol k-8, so the loop is the same at
// any replay rate. Each unique word is correlated against its pattern, and the
// nearest quarter turn is added to the NCO and to every later symbol. While a
// unique word passes the detector input is held at zero, because a pull-in
// during the word would bias the correlation that measures the slip.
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
    UPD_APPLY
  } upd_state_e;

  upd_state_e upd_state;
  logic [ACC_W-1:0] theta;
  logic signed [ACC_W-1:0] freq;
  logic signed [ACC_W-1:0] rate;
  logic [1:0] nco_quarters;
  logic [3:0] accepted;
  logic [ACC_W-1:0] theta_sum;
  logic signed [ACC_W-1:0] freq_sum;

  // Loop error queue: gain terms of each symbol, in order
  typedef struct packed {
    logic signed [ACC_W-1:0] term1;
    logic signed [ACC_W-1:0] term2;
    logic signed [ACC_W-1:0] term3;
    logic [1:0]              rot;
  } loop_err_t;

  loop_err_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr;
  logic [QUEUE_PTR_W-1:0] queue_rd;
  logic [QUEUE_PTR_W:0] queue_count;
  logic queue_push;
  logic queue_pop;
  loop_err_t queue_in;
  loop_err_t next_error;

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
          in_link.ready = !end_seen && room && (upd_state == UPD_READY);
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
  side_t side_pipe[3];
  side_t z_side;
  assign z_side = side_pipe[2];

  bdg_pll_derot u_derot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .phase    (phase_index),
      .in_symbol(in_symbol),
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

  logic d4_valid;
  side_t d4_side;
  logic signed [2*SYMBOL_W-1:0] d4_iq;
  logic signed [2*SYMBOL_W:0] d4_diff;
  logic signed [ERR_W-1:0] d4_da;
  logic signed [ERR_W-1:0] d4_dd_bpsk;
  logic signed [ERR_W-1:0] d4_dd_qpsk;

  logic d5_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The side record is carried whole to keep the stages alike
  side_t d5_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] d5_rot;
  logic signed [ERR_W-1:0] d5_da;
  logic signed [ERR_W-1:0] d5_dd_bpsk;
  logic signed [ERR_W-1:0] d5_dd_qpsk;
  logic signed [ERR_W:0] d5_costas_bpsk;
  logic signed [2*ERR_W+1:0] d5_costas_qpsk;

  logic d6_valid;
  logic d6_pre_gain;
  logic [1:0] d6_rot;
  logic signed [ERR_W-1:0] d6_error;

  logic d7_valid;
  logic [1:0] d7_rot;
  logic signed [GAIN_PRODUCT_W-1:0] d7_product[3];
  logic [5:0] d7_shift[3];

  function automatic logic signed [ERR_W-1:0] sat_error(logic signed [2*ERR_W+1:0] value);
    if (value > (2 * ERR_W + 2)'(131071)) return 18'sd131071;
    if (value < -(2 * ERR_W + 2)'(131071)) return -18'sd131071;
    return ERR_W'(value);
  endfunction

  logic signed [2*SYMBOL_W-1:0] square_i;
  logic signed [2*SYMBOL_W-1:0] square_q;
  assign square_i = z_i * z_i;
  assign square_q = z_q * z_q;

  logic signed [SYMBOL_W+1:0] p1;
  logic signed [SYMBOL_W+2:0] p2;
  assign p1 = (SYMBOL_W + 2)'(d4_iq >>> 14);
  assign p2 = (SYMBOL_W + 3)'(d4_diff >>> 14);

  logic signed [2*ERR_W+1:0] error_select;
  always_comb begin
    error_select = '0;
    case (d5_side.kind)
      KIND_PRE: error_select = (2 * ERR_W + 2)'(d5_da);
      KIND_UW:  error_select = '0;
      default: begin
        if (d5_side.qpsk) begin
          if (dd_mode) error_select = (2 * ERR_W + 2)'(d5_dd_qpsk);
          else error_select = -(d5_costas_qpsk >>> 14);
        end else begin
          if (dd_mode) error_select = (2 * ERR_W + 2)'(d5_dd_bpsk);
          else error_select = (2 * ERR_W + 2)'(d5_costas_bpsk);
        end
      end
    endcase
  end

  bdg_gain_t gain_set[3];
  always_comb begin
    if (d6_pre_gain) begin
      gain_set[0] = start_desc.prof.pll.pre_k1;
      gain_set[1] = start_desc.prof.pll.pre_k2;
      gain_set[2] = start_desc.prof.pll.pre_k3;
    end else begin
      gain_set[0] = start_desc.prof.pll.trk_k1;
      gain_set[1] = start_desc.prof.pll.trk_k2;
      gain_set[2] = start_desc.prof.pll.trk_k3;
    end
  end

  logic signed [GAIN_PRODUCT_W+15:0] term_wide[3];
  always_comb begin
    for (int g = 0; g < 3; g++) begin
      term_wide[g] = ((GAIN_PRODUCT_W + 16)'(d7_product[g]) <<< 16) >>> d7_shift[g];
    end
    queue_in.term1 = ACC_W'(term_wide[0]);
    queue_in.term2 = ACC_W'(term_wide[1]);
    queue_in.term3 = ACC_W'(term_wide[2]);
    queue_in.rot   = d7_rot;
  end
  assign queue_push = d7_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_pipe[0] <= '0;
      side_pipe[1] <= '0;
      side_pipe[2] <= '0;
      d4_valid <= 1'b0;
      d4_side <= '0;
      d4_iq <= '0;
      d4_diff <= '0;
      d4_da <= '0;
      d4_dd_bpsk <= '0;
      d4_dd_qpsk <= '0;
      d5_valid <= 1'b0;
      d5_side <= '0;
      d5_rot <= '0;
      d5_da <= '0;
      d5_dd_bpsk <= '0;
      d5_dd_qpsk <= '0;
      d5_costas_bpsk <= '0;
      d5_costas_qpsk <= '0;
      d6_valid <= 1'b0;
      d6_pre_gain <= 1'b0;
      d6_rot <= '0;
      d6_error <= '0;
      d7_valid <= 1'b0;
      d7_rot <= '0;
      for (int g = 0; g < 3; g++) begin
        d7_product[g] <= '0;
        d7_shift[g]   <= '0;
      end
    end else begin
      side_pipe[0] <= side_in;
      side_pipe[1] <= side_pipe[0];
      side_pipe[2] <= side_pipe[1];

      d4_valid <= z_valid;
      d4_side <= z_side;
      d4_iq <= z_i * z_q;
      d4_diff <= (2 * SYMBOL_W + 1)'(square_i) - (2 * SYMBOL_W + 1)'(square_q);
      d4_da <= ERR_W'(z_q_signed);
      d4_dd_bpsk <= z_i[SYMBOL_W-1] ? -ERR_W'(z_q) : ERR_W'(z_q);
      d4_dd_qpsk <= (z_i[SYMBOL_W-1] ? -ERR_W'(z_q) : ERR_W'(z_q))
          - (z_q[SYMBOL_W-1] ? -ERR_W'(z_i) : ERR_W'(z_i));

      // The quarter-turn decision of a unique word lands with its last symbol
      d5_valid <= d4_valid;
      d5_side <= d4_side;
      d5_rot <= (d4_side.corr_last && d4_side.corr_uw) ? rot_now : 2'd0;
      d5_da <= d4_da;
      d5_dd_bpsk <= d4_dd_bpsk;
      d5_dd_qpsk <= d4_dd_qpsk;
      d5_costas_bpsk <= (ERR_W + 1)'(d4_iq >>> 14);
      d5_costas_qpsk <= p1 * p2;

      d6_valid <= d5_valid;
      d6_pre_gain <= d5_side.pre_gain;
      d6_rot <= d5_rot;
      d6_error <= sat_error(error_select);

      d7_valid <= d6_valid;
      d7_rot <= d6_rot;
      for (int g = 0; g < 3; g++) begin
        d7_product[g] <= d6_error * $signed({1'b0, gain_set[g].mant});
        d7_shift[g]   <= gain_set[g].shift;
      end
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
  assign need_error = (accepted == 4'(LOOP_DELAY));
  assign queue_pop  = (upd_state == UPD_APPLY) && need_error && (queue_count != '0);
  assign next_error = queue_pop ? queue[queue_rd] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) queue[i] <= '0;
    end else if (state == IDLE) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) begin
        queue[queue_wr] <= queue_in;
        queue_wr <= queue_wr + QUEUE_PTR_W'(1);
      end
      if (queue_pop) begin
        queue_rd <= queue_rd + QUEUE_PTR_W'(1);
      end
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(queue_push) - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  // Both sums only depend on state that holds still until the update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      theta_sum <= '0;
      freq_sum  <= '0;
    end else begin
      theta_sum <= theta + ACC_W'(freq);
      freq_sum  <= freq + rate;
    end
  end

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
      lock_limit <= '0;
      lock_value <= '0;
      locked <= 1'b0;
    end else begin
      if (desc_fire && state != IDLE && state != SKIP_WAIT) begin
        end_seen <= 1'b1;
        end_desc <= in_link.desc;
      end

      // NCO update between symbols
      case (upd_state)
        UPD_APPLY: begin
          if (!need_error || queue_count != '0) begin
            theta <= theta_sum + ACC_W'(next_error.term1) + (ACC_W'(next_error.rot) << (ACC_W - 2));
            freq <= freq_sum + next_error.term2;
            rate <= rate + next_error.term3;
            nco_quarters <= nco_quarters + next_error.rot;
            upd_state <= UPD_READY;
          end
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
        lock_pending <= 1'b1;
        lock_limit   <= 32'(start_desc.prof.pll.lock_threshold) * level;
        lock_value   <= lock_proj;
      end
      if (lock_pending) begin
        lock_pending <= 1'b0;
        locked <= (32'(lock_value) <<< 8) >= 32'(lock_limit);
      end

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
            upd_state <= UPD_APPLY;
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
          if (inflight == '0 && fifo_count == '0 && !z_valid && !decide && !lock_pending) begin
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
