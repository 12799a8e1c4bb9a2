// LLR bank checker
module bdg_llr_chk
  import bdg_pkg::*;
#(
    parameter int BANK_DEPTH = BANK_WORDS
) (
    input logic clk,
    input logic rst_n,

    input bdg_bank_state_e [    BANKS-1:0]                         state,
    input logic            [BANK_ID_W-1:0]                         fill_ptr,
    input logic            [BANK_ID_W-1:0]                         dec_ptr,
    input logic            [BANK_ID_W-1:0]                         drain_ptr,
    input logic                                                    fill_wr_en,
    input logic            [    BANKS-1:0]                         ram_rd_en,
    input logic            [    BANKS-1:0]                         ram_wr_en,
    input logic            [    BANKS-1:0][$clog2(BANK_DEPTH)-1:0] ram_rd_addr,
    input logic            [    BANKS-1:0][$clog2(BANK_DEPTH)-1:0] ram_wr_addr,
    input logic            [BANK_ID_W-1:0]                         ldp_sel,
    input logic            [BANK_ID_W-1:0]                         out_sel,

    input logic              filling,
    input logic [COLS_W-1:0] col,

    input logic ldp_rd_en,
    input logic ldp_wr_en,
    input logic out_rd_en,
    input logic out_wr_en,

    input logic                 ldp_rel_valid,
    input logic [BANK_ID_W-1:0] ldp_rel_bank,
    input logic                 out_rel_valid,
    input logic [BANK_ID_W-1:0] out_rel_bank,

    input logic          tok_valid,
    input logic          tok_ready,
    input bdg_tok_kind_e tok_kind,
    input bdg_cw_t       tok_cw,
    input bdg_desc_t     tok_desc,

    input logic in_valid,
    input logic in_ready,
    input logic in_desc_valid,
    input logic in_desc_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int count_state(input bdg_bank_state_e [BANKS-1:0] states,
                                     input bdg_bank_state_e value);
    int n;
    n = 0;
    for (int b = 0; b < BANKS; b++) if (states[b] == value) n++;
    return n;
  endfunction

  // One state per bank, at most one bank per owner
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_legal :
    assert property (state[b] <= BANK_DRAINING);
    a_rd_owner :
    assert property (ram_rd_en[b] |-> $past(
        state[b]
    ) == BANK_DECODING || $past(
        state[b]
    ) == BANK_DRAINING);
    a_wr_owner :
    assert property (ram_wr_en[b] |-> $past(
        state[b]
    ) inside {BANK_FILLING, BANK_DECODING, BANK_DRAINING});
  end

  // Indexes stay inside their arrays, which the banks and the filler hold on
  // the last entry otherwise
  a_ptr_range :
  assert property (fill_ptr < BANK_ID_W'(BANKS) && dec_ptr < BANK_ID_W'(BANKS) &&
                   drain_ptr < BANK_ID_W'(BANKS));
  a_sel_range :
  assert property (ldp_sel < BANK_ID_W'(BANKS) && out_sel < BANK_ID_W'(BANKS));
  a_col_range :
  assert property (filling |-> col < COLS_W'(MAX_COLS_FMT));
  for (genvar b = 0; b < BANKS; b++) begin : g_ram
    a_rd_in_bank :
    assert property (ram_rd_en[b] |-> int'(ram_rd_addr[b]) < BANK_DEPTH);
    a_wr_in_bank :
    assert property (ram_wr_en[b] |-> int'(ram_wr_addr[b]) < BANK_DEPTH);
  end

  a_one_filling :
  assert property (count_state(state, BANK_FILLING) <= 1);
  a_one_decoding :
  assert property (count_state(state, BANK_DECODING) <= 1);
  a_one_draining :
  assert property (count_state(state, BANK_DRAINING) <= 1);

  // Owners touch only the bank they own
  a_fill_own :
  assert property (fill_wr_en |-> state[fill_ptr] == BANK_FILLING);
  a_ldp_own :
  assert property (ldp_rd_en || ldp_wr_en |-> state[dec_ptr] == BANK_DECODING);
  a_out_own :
  assert property (out_rd_en || out_wr_en |-> state[drain_ptr] == BANK_DRAINING);
  a_ldp_rel :
  assert property (ldp_rel_valid |-> ldp_rel_bank == dec_ptr && state[dec_ptr] == BANK_DECODING);
  a_out_rel :
  assert property (out_rel_valid |->
      out_rel_bank == drain_ptr && state[drain_ptr] == BANK_DRAINING);

  // Banks go round in codeword order
  a_cw_full :
  assert property (tok_valid && tok_kind == TOK_CW |-> state[tok_cw.bank] == BANK_FULL);
  a_cw_order :
  assert property (tok_valid && tok_ready && tok_kind == TOK_CW |-> tok_cw.bank == dec_ptr);
  a_drain_order :
  assert property (state[drain_ptr] != BANK_DECODED);

  // Token handshake
  a_tok_hold :
  assert property (tok_valid && !tok_ready |=> tok_valid && $stable(
      tok_kind
  ) && $stable(
      tok_cw
  ) && $stable(
      tok_desc
  ));

  // The link: data and END never taken together
  a_link_split :
  assert property (!(in_valid && in_ready && in_desc_valid && in_desc_ready));

  c_all_busy :
  cover property (count_state(state, BANK_FREE) == 0);
  c_decoded_wait :
  cover property (count_state(state, BANK_DECODED) == 1);

  // Once a codeword of a burst is truncated, every later one is too
  logic cut_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) cut_seen <= 1'b0;
    else if (tok_valid && tok_ready && tok_kind != TOK_CW) cut_seen <= 1'b0;
    else if (tok_valid && tok_ready && tok_cw.truncated) cut_seen <= 1'b1;
  end

  a_truncated_stays :
  assert property (tok_valid && tok_kind == TOK_CW && cut_seen |-> tok_cw.truncated);

  // A truncated codeword is sent only once the link's END is waiting
  a_truncated_after_end :
  assert property (tok_valid && tok_kind == TOK_CW && tok_cw.truncated |-> in_desc_valid);

endmodule
