// Record order and counts, also proved formally: the CW tokens of a burst
// come out as frame records in codeword order with the id of its START, and
// then one status record with the id of its END that counts them
module bdg_out_fv_chk
  import bdg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          tok_valid,
    input logic          tok_ready,
    input bdg_tok_kind_e tok_kind,
    input bdg_desc_t     tok_desc,
    input bdg_cw_t       tok_cw,

    input logic                        rec_valid,
    input logic                        rec_ready,
    input logic      [ AXI_DATA_W-1:0] rec_data,
    input bdg_ring_e                   rec_ring,
    input logic                        rec_first,
    input logic                        rec_last,
    input logic      [REC_BEATS_W-1:0] rec_beats
);

  typedef struct {
    logic [BURST_ID_W-1:0] burst_id;
    logic [BURST_ID_W-1:0] end_id;
    logic [CW_INDEX_W-1:0] codewords;
    int                    tokens;
    int                    frame_beats;
  } burst_t;

  burst_t bursts[$];
  logic [CW_INDEX_W-1:0] cw_indices[$];
  logic [CW_INDEX_W-1:0] exp_cw_index;
  int frames;
  logic known;
  logic [BURST_ID_W-1:0] exp_burst;
  logic [BURST_ID_W-1:0] exp_end_burst;
  logic [CW_INDEX_W-1:0] exp_codewords;
  int exp_tokens;
  int exp_frame_beats;
  bdg_rec_id_t rec_id;
  bdg_frame_info_t frame_info;
  bdg_status_info_t status_info;

  // The first beat holds header words 0x00 to 0x0C
  assign rec_id = rec_data[0+:REC_WORD_W];
  assign frame_info = rec_data[REC_WORD_W+:REC_WORD_W];
  assign status_info = rec_data[REC_WORD_W+:REC_WORD_W];

  // Frame record of 2 + ceil(k / 128) beats, with k = 64 info_cols lift_m
  function automatic int frame_record_beats(input bdg_desc_t desc);
    return 2 + ((int'(desc.modcod.info_cols) * int'(desc.modcod.lift_m) + 1) >> 1);
  endfunction

  // Bursts taken from the decoder, oldest first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      cw_indices.delete();
      frames <= 0;
    end else begin
      if (tok_valid && tok_ready) begin
        if (tok_kind == TOK_START) begin
          bursts.push_back('{burst_id: tok_desc.burst_id, end_id: tok_desc.burst_id,
                           codewords: tok_desc.modcod.codewords, tokens: 0,
                           frame_beats: frame_record_beats(tok_desc)});
        end else if (tok_kind == TOK_CW && bursts.size() > 0) begin
          bursts[$].tokens = bursts[$].tokens + 1;
          cw_indices.push_back(tok_cw.cw_index);
        end else if (tok_kind == TOK_END && bursts.size() > 0) begin
          bursts[$].end_id = tok_desc.burst_id;
        end
      end
      if (rec_valid && rec_ready) begin
        if (rec_first && rec_ring == RING_FRAME) begin
          frames <= frames + 1;
          if (cw_indices.size() > 0) begin
            void'(cw_indices.pop_front());
          end
        end
        if (rec_last && rec_ring == RING_STATUS) begin
          frames <= 0;
          if (bursts.size() > 0) begin
            void'(bursts.pop_front());
          end
        end
      end
    end
  end

  always_comb begin
    known = bursts.size() > 0;
    exp_burst = known ? bursts[0].burst_id : '0;
    exp_end_burst = known ? bursts[0].end_id : '0;
    exp_codewords = known ? bursts[0].codewords : '0;
    exp_tokens = known ? bursts[0].tokens : 0;
    exp_frame_beats = known ? bursts[0].frame_beats : 0;
    exp_cw_index = cw_indices.size() > 0 ? cw_indices[0] : '0;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); record_has_burst :
  assert property (rec_valid && rec_first |-> known);
  frame_in_order :
  assert property (rec_valid && rec_first && rec_ring == RING_FRAME |->
      rec_id.rec_type == REC_TYPE_FRAME && rec_id.burst_id == exp_burst
      && frame_info.cw_index == exp_cw_index && frame_info.codewords == exp_codewords
      && frames < exp_tokens);
  status_after_frames :
  assert property (rec_valid && rec_first && rec_ring == RING_STATUS |->
      rec_id.rec_type == REC_TYPE_STATUS && rec_id.burst_id == exp_end_burst
      && frames == exp_tokens && int'(status_info.frames) == exp_tokens);
  frame_length :
  assert property (rec_valid && rec_first && rec_ring == RING_FRAME |->
      int'(rec_beats) == exp_frame_beats);
  status_length :
  assert property (rec_valid && rec_first && rec_ring == RING_STATUS |->
      int'(rec_beats) == (STATUS_RECORD_BYTES + (status_info.cmb_words ? STATUS_CMB_BYTES : 0)) / 16);

endmodule
