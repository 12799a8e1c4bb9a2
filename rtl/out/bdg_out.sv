// Output unit. For each decoded bank we read the information words twice:
// the first pass derandomizes and checks the CRC, then the 32-byte frame
// header goes out, and the second pass derandomizes again and sends the
// block, two words per beat. Each burst ends with a status record built from
// its END descriptor and, for a burst with a window, the combiner's report of
// that window, which adds a fifth beat when the combiner was enabled. Records
// leave through a small FIFO whose slots are reserved before the bank reads
// that fill them are issued.
module bdg_out
  import bdg_pkg::*;
#(
    parameter int CMB_DEPTH = 32
) (
    input logic              clk,
    input logic              rst_n,
          bdg_tok_if.dst     tok,
          bdg_bank_if.owner  bank,
          bdg_free_if.src    release_bank,
          bdg_rec_if.src     rec,
          bdg_cfg_if.unit    cfg,
          bdg_evt_if.out     evt,
          bdg_cmb_rec_if.dst cmb_rec
);

  localparam int WORD_W = LANES;
  localparam int WORDS_W = BANK_ADDR_W;
  localparam int CRC_W = 32;
  localparam int DERAND_W = DERAND_POLY_W;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = FIFO_PTR_W + 1;
  localparam int HEADER_BEATS = FRAME_HEADER_BYTES / AXI_STRB_W;
  localparam int STATUS_BEATS = STATUS_RECORD_BYTES / AXI_STRB_W;
  localparam int CMB_BEATS = STATUS_CMB_BYTES / AXI_STRB_W;
  localparam int BEAT_INDEX_W = $clog2(STATUS_BEATS + CMB_BEATS);
  localparam int BEAT_SLOTS = 1 << BEAT_INDEX_W;
  localparam int WORD_BYTES_LOG2 = $clog2(WORD_W / 8);
  localparam int BEAT_BYTES_LOG2 = $clog2(AXI_STRB_W);
  localparam int COUNT_W = CW_INDEX_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef enum logic [3:0] {
    S_IDLE,
    S_SETUP,
    S_CHECK,
    S_CHECK_WAIT,
    S_COMPARE,
    S_HEADER,
    S_SEND,
    S_SEND_WAIT,
    S_RELEASE,
    S_STATUS_CALC,
    S_STATUS_SEND
  } state_e;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]  data;
    logic                   first;
    logic                   last;
    bdg_ring_e              ring;
    logic [REC_BEATS_W-1:0] beats;
    logic                   crc_fail;
    logic                   parity_fail;
    logic                   page;
  } beat_t;

  localparam logic [REC_BYTES_W-1:0] CRC_BYTES = REC_BYTES_W'(CRC_W / 8);
  localparam logic [REC_BEATS_W-1:0] HEADER_BEAT_COUNT = REC_BEATS_W'(HEADER_BEATS);
  localparam logic [REC_BEATS_W-1:0] STATUS_BEAT_COUNT = REC_BEATS_W'(STATUS_BEATS);
  localparam logic [REC_BEATS_W-1:0] STATUS_CMB_BEAT_COUNT = REC_BEATS_W'(STATUS_BEATS + CMB_BEATS);
  localparam logic [FIFO_COUNT_W-1:0] FIFO_FULL = FIFO_COUNT_W'(FIFO_DEPTH);
  localparam logic [BEAT_INDEX_W-1:0] HEADER_LAST = BEAT_INDEX_W'(HEADER_BEATS - 1);
  localparam logic [BEAT_INDEX_W-1:0] STATUS_LAST = BEAT_INDEX_W'(STATUS_BEATS - 1);
  localparam logic [BEAT_INDEX_W-1:0] STATUS_CMB_LAST = BEAT_INDEX_W'(STATUS_BEATS + CMB_BEATS - 1);

  // Record FIFO pointers wrap on their own
  if (FIFO_DEPTH != (1 << FIFO_PTR_W)) begin : g_fifo_depth_check
    $fatal(1, "bdg_out: record FIFO depth %0d is not a power of two", FIFO_DEPTH);
  end

  // Record layouts fill their beats exactly
  if ($bits(
          bdg_frame_header_t
      ) != HEADER_BEATS * AXI_DATA_W || $bits(
          bdg_status_record_t
      ) != STATUS_BEATS * AXI_DATA_W || $bits(
          bdg_status_cmb_t
      ) != CMB_BEATS * AXI_DATA_W) begin : g_record_size_check
    $fatal(1, "bdg_out: record header structs do not match the record sizes");
  end

  // Reflected CRC-32, one bit per step in information bit order
  function automatic logic [CRC_W-1:0] crc_bit(input logic [CRC_W-1:0] crc, input logic data);
    return (crc >> 1) ^ ((crc[0] ^ data) ? CRC_POLY : '0);
  endfunction

  function automatic logic [CRC_W-1:0] crc_full(input logic [CRC_W-1:0] crc,
                                                input logic [WORD_W-1:0] data);
    logic [CRC_W-1:0] value;
    value = crc;
    for (int i = 0; i < WORD_W; i++) begin
      value = crc_bit(value, data[i]);
    end
    return value;
  endfunction

  function automatic logic [CRC_W-1:0] crc_half(input logic [CRC_W-1:0] crc,
                                                input logic [CRC_W-1:0] data);
    logic [CRC_W-1:0] value;
    value = crc;
    for (int i = 0; i < CRC_W; i++) begin
      value = crc_bit(value, data[i]);
    end
    return value;
  endfunction

  state_e state;

  // Burst context from the START token
  logic [BURST_ID_W-1:0] ctx_burst_id;
  logic [ENTRY_W-1:0] ctx_entry;
  logic [PROFILE_W-1:0] ctx_profile;
  logic ctx_page;
  logic [MODCOD_IDX_W-1:0] ctx_modcod_index;
  logic [CW_INDEX_W-1:0] ctx_codewords;
  logic ctx_overrun;
  logic [TIME_W-1:0] ctx_arrival;
  logic [COLS_W-1:0] ctx_info_cols;
  logic [LIFT_W-1:0] ctx_lift_m;
  logic [WORDS_W-1:0] words;
  logic [REC_BYTES_W-1:0] payload_bytes;
  logic [REC_BEATS_W-1:0] record_beats;
  logic [REC_BYTES_W-1:0] record_bytes;

  // Codeword context from the CW token
  logic [BANK_ID_W-1:0] cw_bank;
  logic [CW_INDEX_W-1:0] cw_index;
  logic cw_truncated;
  logic [ITERATIONS_W-1:0] cw_iterations;
  logic cw_parity_ok;

  // Per-burst and running counters
  logic [COUNT_W-1:0] frames_count;
  logic [COUNT_W-1:0] frames_crc_ok;
  logic [COUNT_W-1:0] frames_parity_ok;
  logic [FRAME_SEQ_W-1:0] frame_seq;
  logic [STATUS_SEQ_W-1:0] status_seq;

  // Bank read pipeline
  logic [WORDS_W-1:0] read_word;
  logic read_issue;
  logic read_last;
  logic sending;
  logic [BANK_RD_LATENCY-1:0] pipe_valid;
  logic [BANK_RD_LATENCY-1:0] pipe_last;
  logic [BANK_RD_LATENCY-1:0] pipe_odd;
  logic [LANES-1:0] derand_bits;
  logic [LANES-1:0] derand_delay;
  logic derand_busy;
  logic derand_setup;
  logic derand_restart;
  logic [LANES-1:0] signs;
  logic hard_valid;
  logic hard_last;
  logic hard_odd;
  logic [WORD_W-1:0] hard_word;
  logic [WORD_W-1:0] pend_low;

  // CRC check
  logic [CRC_W-1:0] crc_state;
  logic [CRC_W-1:0] crc_received;
  logic [CRC_W-1:0] crc_computed;
  logic crc_done;
  logic crc_ok;
  logic send_done;

  // Records
  bdg_frame_header_t header;
  logic [HEADER_BEATS-1:0][AXI_DATA_W-1:0] header_beats;
  bdg_status_record_t status_rec;
  bdg_status_cmb_t status_cmb;
  logic [BEAT_SLOTS-1:0][AXI_DATA_W-1:0] status_beats;
  logic [REC_WORD_W-1:0] status_arrival_low;
  logic status_page;
  logic [BEAT_INDEX_W-1:0] status_last;
  logic [REC_BEATS_W-1:0] status_beat_count;
  logic [BEAT_INDEX_W-1:0] beat_index;

  // Combiner reports
  logic status_window;
  logic report_wait;
  logic report_pop;
  logic report_valid;
  bdg_cmb_rec_t report;
  /* verilator lint_off UNUSEDSIGNAL */
  // The report's burst id and the queue's fill are watched by the bound checker only
  logic [BURST_ID_W-1:0] report_burst_id;
  logic [$clog2(CMB_DEPTH+1)-1:0] report_stored;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output FIFO
  beat_t fifo_mem[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_wr;
  logic [FIFO_PTR_W-1:0] fifo_rd;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [FIFO_COUNT_W-1:0] committed;
  logic fifo_push;
  logic fifo_pop;
  logic reserve;
  beat_t push_beat;
  beat_t head_beat;

  logic tok_take;
  logic release_done;
  logic header_push;
  logic status_push;
  logic data_push;

  assign tok.ready = rst_n && (state == S_IDLE);
  assign tok_take = tok.valid && tok.ready;
  assign release_bank.valid = rst_n && (state == S_RELEASE);
  assign release_bank.bank = cw_bank;
  assign release_done = release_bank.valid && release_bank.ready;

  // Burst sizes
  always_ff @(posedge clk) begin
    words <= WORDS_W'(ctx_info_cols) * WORDS_W'(ctx_lift_m);
    payload_bytes <= (REC_BYTES_W'(words) << WORD_BYTES_LOG2) - CRC_BYTES;
    record_beats <= HEADER_BEAT_COUNT + ((words + 1'b1) >> 1);
    record_bytes <= REC_BYTES_W'(record_beats) << BEAT_BYTES_LOG2;
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      beat_index <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          if (tok_take) begin
            case (tok.kind)
              TOK_START: state <= S_SETUP;
              TOK_CW: state <= S_CHECK;
              TOK_END: state <= S_STATUS_CALC;
              default: state <= S_IDLE;
            endcase
          end
        end
        S_SETUP: begin
          if (!derand_busy) begin
            state <= S_IDLE;
          end
        end
        S_CHECK: begin
          if (read_last) begin
            state <= S_CHECK_WAIT;
          end
        end
        S_CHECK_WAIT: begin
          if (crc_done) begin
            state <= S_COMPARE;
          end
        end
        S_COMPARE: begin
          state <= S_HEADER;
          beat_index <= '0;
        end
        S_HEADER: begin
          if (header_push) begin
            beat_index <= beat_index + 1'b1;
            if (beat_index == HEADER_LAST) begin
              state <= S_SEND;
            end
          end
        end
        S_SEND: begin
          if (read_issue && read_last) begin
            state <= S_SEND_WAIT;
          end
        end
        S_SEND_WAIT: begin
          if (send_done) begin
            state <= S_RELEASE;
          end
        end
        S_RELEASE: begin
          if (release_done) begin
            state <= S_IDLE;
          end
        end
        S_STATUS_CALC: begin
          if (!report_wait) begin
            state <= S_STATUS_SEND;
          end
          beat_index <= '0;
        end
        S_STATUS_SEND: begin
          if (status_push) begin
            beat_index <= beat_index + 1'b1;
            if (beat_index == status_last) begin
              state <= S_IDLE;
            end
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // Token contents
  always_ff @(posedge clk) begin
    if (tok_take && tok.kind == TOK_START) begin
      ctx_burst_id <= tok.desc.burst_id;
      ctx_entry <= tok.desc.entry;
      ctx_profile <= tok.desc.profile;
      ctx_page <= tok.desc.page;
      ctx_modcod_index <= tok.desc.modcod_index;
      ctx_codewords <= tok.desc.modcod.codewords;
      ctx_overrun <= tok.desc.flags.overrun;
      ctx_arrival <= tok.desc.acq.arrival_time;
      ctx_info_cols <= tok.desc.modcod.info_cols;
      ctx_lift_m <= tok.desc.modcod.lift_m;
    end
    if (tok_take && tok.kind == TOK_CW) begin
      cw_bank <= tok.cw.bank;
      cw_index <= tok.cw.cw_index;
      cw_truncated <= tok.cw.truncated;
      cw_iterations <= tok.cw.iterations;
      cw_parity_ok <= tok.cw.parity_ok;
    end
  end

  // Derandomizer
  assign derand_setup   = tok_take && tok.kind == TOK_START;
  assign derand_restart = (tok_take && tok.kind == TOK_CW) || (state == S_COMPARE);

  bdg_out_derand #(
      .DERAND_W(DERAND_W)
  ) u_derand (
      .clk    (clk),
      .rst_n  (rst_n),
      .setup  (derand_setup),
      .poly   (cfg.cfg.derand_poly),
      .seed   (cfg.cfg.derand_seed),
      .busy   (derand_busy),
      .restart(derand_restart),
      .step   (read_issue),
      .bits   (derand_bits)
  );

  // Bank reads; a send-pass read of an even word reserves its beat's FIFO slot
  assign reserve = (state == S_SEND) && !read_word[0] && (committed < FIFO_FULL);
  assign read_issue = (state == S_CHECK) || ((state == S_SEND) && (read_word[0] || reserve));
  assign read_last = (read_word == words - 1'b1);
  assign bank.rd_en = rst_n && read_issue;
  assign bank.rd_addr = read_word;
  assign bank.wr_en = 1'b0;
  assign bank.wr_addr = '0;
  assign bank.wr_data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_word <= '0;
      sending <= 1'b0;
      pipe_valid <= '0;
    end else begin
      if (tok_take) begin
        read_word <= '0;
        sending   <= 1'b0;
      end else if (state == S_COMPARE) begin
        read_word <= '0;
        sending   <= 1'b1;
      end else if (read_issue) begin
        read_word <= read_word + 1'b1;
      end
      pipe_valid <= {pipe_valid[BANK_RD_LATENCY-2:0], read_issue};
    end
  end

  always_ff @(posedge clk) begin
    pipe_last <= {pipe_last[BANK_RD_LATENCY-2:0], read_last};
    pipe_odd <= {pipe_odd[BANK_RD_LATENCY-2:0], read_word[0]};
    derand_delay <= derand_bits;
  end

  // Hard decisions
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      signs[lane] = bank.rd_data[POST_W*lane+POST_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hard_valid <= 1'b0;
    end else begin
      hard_valid <= pipe_valid[BANK_RD_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    hard_last <= pipe_last[BANK_RD_LATENCY-1];
    hard_odd  <= pipe_odd[BANK_RD_LATENCY-1];
    hard_word <= signs ^ derand_delay;
  end

  // CRC over the payload; the last 32 bits of the block are the received CRC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_done  <= 1'b0;
      send_done <= 1'b0;
    end else begin
      if (tok_take) begin
        crc_done  <= 1'b0;
        send_done <= 1'b0;
      end else if (hard_valid && hard_last) begin
        crc_done  <= 1'b1;
        send_done <= sending;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tok_take) begin
      crc_state <= CRC_INIT;
    end else if (hard_valid && !sending) begin
      if (hard_last) begin
        crc_state <= crc_half(crc_state, hard_word[CRC_W-1:0]);
        crc_received <= hard_word[WORD_W-1:CRC_W];
      end else begin
        crc_state <= crc_full(crc_state, hard_word);
      end
    end
  end

  assign crc_computed = ~crc_state;

  // Frame header
  always_ff @(posedge clk) begin
    if (state == S_COMPARE) begin
      crc_ok <= (crc_computed == crc_received);
      header <= '0;
      header.id.rec_type <= REC_TYPE_FRAME;
      header.id.modcod_index <= ctx_modcod_index;
      header.id.page <= ctx_page;
      header.id.profile <= ctx_profile;
      header.id.entry <= ctx_entry;
      header.id.burst_id <= ctx_burst_id;
      header.info.iterations <= cw_iterations;
      header.info.overrun <= ctx_overrun;
      header.info.truncated <= cw_truncated;
      header.info.parity_ok <= cw_parity_ok;
      header.info.crc_ok <= (crc_computed == crc_received);
      header.info.codewords <= ctx_codewords;
      header.info.cw_index <= cw_index;
      header.payload_bytes <= payload_bytes;
      header.record_bytes <= record_bytes;
      header.frame_seq <= frame_seq;
      header.crc_received <= crc_received;
      header.crc_computed <= crc_computed;
      header.arrival_time <= ctx_arrival;
    end
  end

  assign header_beats = header;

  // Counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_count <= '0;
      frames_crc_ok <= '0;
      frames_parity_ok <= '0;
      frame_seq <= '0;
      status_seq <= '0;
    end else begin
      if (tok_take && tok.kind == TOK_START) begin
        frames_count <= '0;
        frames_crc_ok <= '0;
        frames_parity_ok <= '0;
      end else if (state == S_HEADER && header_push && beat_index == '0) begin
        frames_count <= frames_count + 1'b1;
        frames_crc_ok <= frames_crc_ok + COUNT_W'(crc_ok);
        frames_parity_ok <= frames_parity_ok + COUNT_W'(cw_parity_ok);
        frame_seq <= frame_seq + 1'b1;
      end
      if (state == S_STATUS_SEND && status_push && beat_index == '0) begin
        status_seq <= status_seq + 1'b1;
      end
    end
  end

  // Combiner report of the burst's window. Missed entries and configuration
  // errors had no window, so they take none. A window that overran can end its
  // burst while still open, and the record then waits for its report.
  bdg_out_cmb #(
      .DEPTH(CMB_DEPTH)
  ) u_cmb (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmb_rec      (cmb_rec),
      .pop          (report_pop),
      .head_valid   (report_valid),
      .head_burst_id(report_burst_id),
      .head_rec     (report),
      .stored       (report_stored)
  );

  assign report_wait = status_window && !report_valid;
  assign report_pop  = (state == S_STATUS_CALC) && status_window && report_valid;

  always_ff @(posedge clk) begin
    if (tok_take && tok.kind == TOK_END) begin
      status_window <= !(tok.desc.flags.missed || tok.desc.flags.config_err);
      status_cmb <= '0;
      status_last <= STATUS_LAST;
      status_beat_count <= STATUS_BEAT_COUNT;
    end else if (report_pop && report.enabled) begin
      status_cmb.flags.source <= report.source;
      status_cmb.flags.locked <= report.locked;
      status_cmb.flags.fallback <= report.fallback;
      status_cmb.flags.align_err <= report.align_err;
      status_cmb.flags.delay_err <= report.delay_err;
      status_cmb.flags.aligned <= report.aligned;
      status_cmb.tau <= report.tau;
      status_cmb.theta <= report.theta;
      status_last <= STATUS_CMB_LAST;
      status_beat_count <= STATUS_CMB_BEAT_COUNT;
    end
  end

  // Status record
  always_ff @(posedge clk) begin
    if (tok_take && tok.kind == TOK_END) begin
      status_page <= tok.desc.page;
      status_arrival_low <= tok.desc.acq.arrival_time[REC_WORD_W-1:0];
      status_rec <= '0;
      status_rec.id.rec_type <= REC_TYPE_STATUS;
      status_rec.id.modcod_index <= tok.desc.modcod_index;
      status_rec.id.page <= tok.desc.page;
      status_rec.id.profile <= tok.desc.profile;
      status_rec.id.entry <= tok.desc.entry;
      status_rec.id.burst_id <= tok.desc.burst_id;
      status_rec.info.carrier <= tok.desc.prof.carrier.mode;
      status_rec.info.pm_qpsk <= tok.desc.flags.pm_qpsk;
      status_rec.info.frames_parity_ok <= frames_parity_ok;
      status_rec.info.frames_crc_ok <= frames_crc_ok;
      status_rec.info.frames <= frames_count;
      status_rec.info.locked <= tok.desc.res.locked;
      status_rec.info.detect <= tok.desc.acq.detect;
      status_rec.info.slip <= tok.desc.flags.slip;
      status_rec.info.truncated <= tok.desc.flags.truncated;
      status_rec.info.empty_entry <= tok.desc.flags.empty_entry;
      status_rec.info.no_detect <= tok.desc.flags.no_detect;
      status_rec.info.overrun <= tok.desc.flags.overrun;
      status_rec.info.win_cut <= tok.desc.flags.win_cut;
      status_rec.info.config_err <= tok.desc.flags.config_err;
      status_rec.info.missed <= tok.desc.flags.missed;
      status_rec.status_seq <= status_seq;
      status_rec.hdr_margin <= tok.desc.res.hdr_margin;
      status_rec.overrun_count <= tok.desc.res.overrun_count;
      status_rec.win_time <= tok.desc.win_time;
      status_rec.peak <= tok.desc.acq.peak;
      status_rec.noise <= tok.desc.acq.noise;
      status_rec.peak_pos.slips <= tok.desc.res.slips;
      status_rec.peak_pos.peak_hyp <= tok.desc.acq.peak_hyp;
      status_rec.peak_pos.peak_bin <= tok.desc.acq.peak_bin;
      status_rec.index.index_frac <= tok.desc.acq.index_frac;
      status_rec.index.index <= tok.desc.acq.index;
      status_rec.freq <= tok.desc.acq.freq;
      status_rec.phase <= tok.desc.acq.phase;
      status_rec.amplitude <= tok.desc.acq.amplitude;
      status_rec.snr_pre <= tok.desc.res.snr_pre;
      status_rec.snr_pay <= tok.desc.res.snr_pay;
      status_rec.pll_freq <= tok.desc.res.pll_freq;
      status_rec.tim_rate <= tok.desc.res.tim_rate;
    end else if (state == S_STATUS_CALC) begin
      status_rec.arrival_offset <= status_arrival_low - status_rec.win_time[REC_WORD_W-1:0];
      if (report_pop) begin
        status_rec.info.cmb_words <= report.enabled;
      end
    end
  end

  // Unused slots of the beat index read as zero
  assign status_beats = (BEAT_SLOTS * AXI_DATA_W)'({status_cmb, status_rec});

  // Beats into the FIFO
  assign header_push = (state == S_HEADER) && (committed < FIFO_FULL);
  assign status_push = (state == S_STATUS_SEND) && (committed < FIFO_FULL);
  assign data_push = hard_valid && sending && (hard_odd || hard_last);

  always_ff @(posedge clk) begin
    if (hard_valid && sending && !hard_odd) begin
      pend_low <= hard_word;
    end
  end

  always_comb begin
    push_beat = '0;
    push_beat.ring = RING_FRAME;
    push_beat.beats = record_beats;
    push_beat.crc_fail = !crc_ok;
    push_beat.parity_fail = !cw_parity_ok;
    push_beat.page = ctx_page;
    if (state == S_STATUS_SEND) begin
      push_beat.data  = status_beats[beat_index];
      push_beat.first = (beat_index == '0);
      push_beat.last  = (beat_index == status_last);
      push_beat.ring  = RING_STATUS;
      push_beat.beats = status_beat_count;
      push_beat.page  = status_page;
    end else if (state == S_HEADER) begin
      push_beat.data  = header_beats[beat_index[0]];
      push_beat.first = (beat_index == '0);
    end else begin
      push_beat.data = hard_odd ? {hard_word, pend_low} : {{WORD_W{1'b0}}, hard_word};
      push_beat.last = hard_last;
    end
  end

  assign fifo_push = header_push || status_push || data_push;
  assign fifo_pop  = rec.valid && rec.ready;
  assign head_beat = fifo_mem[fifo_rd];

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr] <= push_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr <= '0;
      fifo_rd <= '0;
      fifo_count <= '0;
      committed <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr <= fifo_wr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd <= fifo_rd + 1'b1;
      end
      fifo_count <= fifo_count + FIFO_COUNT_W'(fifo_push) - FIFO_COUNT_W'(fifo_pop);
      committed <= committed + FIFO_COUNT_W'(header_push || status_push || reserve)
          - FIFO_COUNT_W'(fifo_pop);
    end
  end

  assign rec.valid = rst_n && (fifo_count != '0);
  assign rec.data  = head_beat.data;
  assign rec.ring  = head_beat.ring;
  assign rec.first = head_beat.first;
  assign rec.last  = head_beat.last;
  assign rec.beats = head_beat.beats;

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.frame <= 1'b0;
      evt.frame_crc_fail <= 1'b0;
      evt.frame_parity_fail <= 1'b0;
      evt.status <= 1'b0;
      evt.status_page <= 1'b0;
    end else begin
      evt.frame <= fifo_pop && head_beat.last && head_beat.ring == RING_FRAME;
      evt.frame_crc_fail <= fifo_pop && head_beat.last && head_beat.ring == RING_FRAME
          && head_beat.crc_fail;
      evt.frame_parity_fail <= fifo_pop && head_beat.last && head_beat.ring == RING_FRAME
          && head_beat.parity_fail;
      evt.status <= fifo_pop && head_beat.last && head_beat.ring == RING_STATUS;
      evt.status_page <= fifo_pop && head_beat.last && head_beat.ring == RING_STATUS
          && head_beat.page;
    end
  end

endmodule
