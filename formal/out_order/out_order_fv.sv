// Frames leave in burst order with exact counts: for every burst of START,
// n CW tokens and END, the output unit sends n frame records in codeword
// order and then one status record, with the burst's id and count
module out_order_fv
  import bdg_pkg::*;
#(
    parameter int MAX_CW = 3,
    parameter int MAX_INFO_COLS = 4,
    parameter int MAX_LIFT_M = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      tok_offer,
    input logic    [ CW_INDEX_W-1:0] src_codewords,
    input logic    [ CW_INDEX_W-1:0] src_tokens,
    input logic    [     COLS_W-1:0] src_info_cols,
    input logic    [     LIFT_W-1:0] src_lift_m,
    input logic    [  BANK_ID_W-1:0] src_bank,
    input bdg_cw_t                   src_flags,
    input logic    [BANK_DATA_W-1:0] bank_data,
    input logic                      release_ready,
    input logic                      rec_ready,
    input logic                      report_offer,
    input logic                      report_enabled
);

  bdg_tok_if tok ();
  bdg_bank_if bank ();
  bdg_free_if release_bank ();
  bdg_rec_if rec ();
  bdg_cfg_if cfg ();
  bdg_evt_if evt ();
  bdg_cmb_rec_if cmb_rec ();

  // Reports run at most two bursts ahead here, so a short queue holds them
  bdg_out #(
      .CMB_DEPTH(4)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .tok         (tok),
      .bank        (bank),
      .release_bank(release_bank),
      .rec         (rec),
      .cfg         (cfg),
      .evt         (evt),
      .cmb_rec     (cmb_rec)
  );

  assign cfg.cfg = '0;
  assign bank.rd_data = bank_data;
  assign release_bank.ready = release_ready;
  assign rec.ready = rec_ready;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Per-burst choices, kept until the burst's status record has left
  typedef struct packed {
    logic [CW_INDEX_W-1:0]  codewords;
    logic [CW_INDEX_W-1:0]  tokens;
    logic [REC_BEATS_W-1:0] frame_beats;
  } burst_t;

  burst_t table_q[4];

  // Token source: START, src_tokens CW tokens, END
  typedef enum logic [1:0] {
    SRC_START,
    SRC_CW,
    SRC_END
  } src_e;

  src_e src_phase;
  logic [BURST_ID_W-1:0] src_burst;
  logic [CW_INDEX_W-1:0] src_cw;
  logic [CW_INDEX_W-1:0] src_count;
  logic tok_take;
  logic [LIFT_W+COLS_W-1:0] src_words;
  logic [REC_BEATS_W-1:0] src_frame_beats;

  assign src_words = (LIFT_W + COLS_W)'(src_info_cols) * (LIFT_W + COLS_W)'(src_lift_m);
  assign src_frame_beats = REC_BEATS_W'(2) + REC_BEATS_W'((src_words + 1'b1) >> 1);

  always_comb begin
    tok.valid = rst_n && tok_offer;
    tok.desc = '0;
    tok.cw = '0;
    tok.desc.burst_id = src_burst;
    case (src_phase)
      SRC_START: begin
        tok.kind = TOK_START;
        tok.desc.kind = DESC_START;
        tok.desc.modcod.codewords = src_codewords;
        tok.desc.modcod.info_cols = src_info_cols;
        tok.desc.modcod.lift_m = src_lift_m;
      end
      SRC_CW: begin
        tok.kind = TOK_CW;
        tok.cw = src_flags;
        tok.cw.bank = src_bank;
        tok.cw.cw_index = src_cw;
      end
      default: begin
        tok.kind = TOK_END;
        tok.desc.kind = DESC_END;
      end
    endcase
  end

  assign tok_take = tok.valid && tok.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_phase <= SRC_START;
      src_burst <= '0;
      src_cw <= '0;
      src_count <= '0;
    end else if (tok_take) begin
      case (src_phase)
        SRC_START: begin
          table_q[src_burst[1:0]] <= '{
              codewords: src_codewords,
              tokens: src_tokens,
              frame_beats: src_frame_beats
          };
          src_count <= src_tokens;
          src_cw <= '0;
          src_phase <= (src_tokens == '0) ? SRC_END : SRC_CW;
        end
        SRC_CW: begin
          src_cw <= src_cw + 1'b1;
          if (src_cw + 1'b1 == src_count) begin
            src_phase <= SRC_END;
          end
        end
        default: begin
          src_burst <= src_burst + 1'b1;
          src_phase <= SRC_START;
        end
      endcase
    end
  end

  // Previous-clock copies for the hold rules
  logic tok_valid_q;
  logic tok_ready_q;
  logic [CW_INDEX_W-1:0] src_codewords_q;
  logic [CW_INDEX_W-1:0] src_tokens_q;
  logic [COLS_W-1:0] src_info_cols_q;
  logic [LIFT_W-1:0] src_lift_m_q;
  logic [BANK_ID_W-1:0] src_bank_q;
  bdg_cw_t src_flags_q;

  always_ff @(posedge clk) begin
    tok_valid_q <= tok.valid;
    tok_ready_q <= tok.ready;
    src_codewords_q <= src_codewords;
    src_tokens_q <= src_tokens;
    src_info_cols_q <= src_info_cols;
    src_lift_m_q <= src_lift_m;
    src_bank_q <= src_bank;
    src_flags_q <= src_flags;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (src_tokens <= CW_INDEX_W'(MAX_CW));
    assume (src_info_cols >= COLS_W'(1) && src_info_cols <= COLS_W'(MAX_INFO_COLS));
    assume (src_lift_m >= LIFT_W'(1) && src_lift_m <= LIFT_W'(MAX_LIFT_M));
    if (started && rst_n && tok_valid_q && !tok_ready_q) begin
      assume (tok_offer);
      assume (src_codewords == src_codewords_q && src_tokens == src_tokens_q);
      assume (src_info_cols == src_info_cols_q && src_lift_m == src_lift_m_q);
      assume (src_bank == src_bank_q && src_flags == src_flags_q);
    end
  end

  // Record monitor
  logic [BURST_ID_W-1:0] out_burst;
  logic [CW_INDEX_W-1:0] out_frames;
  logic [REC_BEATS_W-1:0] out_beat;
  logic [REC_BEATS_W-1:0] out_beats;
  logic [31:0] frame_seq;
  logic [15:0] status_seq;
  logic rec_take;
  burst_t expected;
  bdg_rec_id_t rec_id;
  bdg_frame_info_t frame_info;
  bdg_status_info_t status_info;

  assign rec_take = rec.valid && rec.ready;
  assign rec_id = rec.data[0+:REC_WORD_W];
  assign frame_info = rec.data[REC_WORD_W+:REC_WORD_W];
  assign status_info = rec.data[REC_WORD_W+:REC_WORD_W];
  assign expected = table_q[out_burst[1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_burst  <= '0;
      out_frames <= '0;
      out_beat   <= '0;
      out_beats  <= '0;
      frame_seq  <= '0;
      status_seq <= '0;
    end else if (rec_take) begin
      out_beat <= rec.last ? '0 : out_beat + 1'b1;
      if (rec.first) begin
        out_beats <= rec.beats;
        if (rec.ring == RING_FRAME) begin
          out_frames <= out_frames + 1'b1;
          frame_seq  <= frame_seq + 1'b1;
        end else begin
          status_seq <= status_seq + 1'b1;
        end
      end
      if (rec.last && rec.ring == RING_STATUS) begin
        out_burst  <= out_burst + 1'b1;
        out_frames <= '0;
      end
    end
  end

  // Combiner reports: one per burst, in order, each free to have its words,
  // and never more than two ahead of the burst being sent
  logic [BURST_ID_W-1:0] report_burst;
  logic report_words[4];

  assign cmb_rec.valid = rst_n && report_offer && BURST_ID_W'(report_burst - out_burst) < 2'd2;
  assign cmb_rec.burst_id = report_burst;
  always_comb begin
    cmb_rec.rec = '0;
    cmb_rec.rec.enabled = report_enabled;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_burst <= '0;
    end else if (cmb_rec.valid) begin
      report_words[report_burst[1:0]] <= report_enabled;
      report_burst <= report_burst + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // The source is never more than two bursts ahead of the records
      assert (BURST_ID_W'(src_burst - out_burst) <= BURST_ID_W'(2));

      if (rec.valid) begin
        // Record framing
        assert (rec.first == (out_beat == '0));
        if (!rec.first) begin
          assert (rec.beats == out_beats);
          assert (rec.last == (out_beat == out_beats - 1'b1));
        end else begin
          assert (rec.last == (rec.beats == REC_BEATS_W'(1)));
        end

        // Frame records of the burst, in codeword order, then its status record
        if (rec.first && rec.ring == RING_FRAME) begin
          assert (rec_id.rec_type == REC_TYPE_FRAME);
          assert (rec_id.burst_id == out_burst);
          assert (frame_info.cw_index == out_frames);
          assert (frame_info.codewords == expected.codewords);
          assert (out_frames < expected.tokens);
          assert (rec.beats == expected.frame_beats);
        end
        if (rec.first && rec.ring == RING_STATUS) begin
          assert (rec_id.rec_type == REC_TYPE_STATUS);
          assert (rec_id.burst_id == out_burst);
          assert (out_frames == expected.tokens);
          assert (status_info.frames == expected.tokens);
          assert (status_info.cmb_words == report_words[out_burst[1:0]]);
          assert (rec.beats == REC_BEATS_W'(report_words[out_burst[1:0]] ? 5 : 4));
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (rec_take && rec.first && rec.ring == RING_STATUS && status_info.frames == CW_INDEX_W'(1));
      cover (rec_take && rec.first && rec.ring == RING_STATUS && out_burst == 8'd1);
      cover (rec_take && rec.last && rec.ring == RING_STATUS && rec.beats == REC_BEATS_W'(5));
    end
  end

endmodule
