// Bank ownership as the unit boundary tells it, also proved formally. A CW
// token hands its bank to the decoder, the decoder's release hands it to the
// output unit, and the output unit's release returns it. The bank state
// inside the LLR unit must name that owner at every clock.
module bdg_llr_fv_chk
  import bdg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input bdg_bank_state_e [BANKS-1:0] state,
    input logic [BANK_ID_W-1:0] fill_ptr,
    input logic fill_wr_en,
    input logic [BANKS-1:0] ram_rd_en,
    input logic [BANKS-1:0] ram_wr_en,
    input logic ldp_rd_en,
    input logic ldp_wr_en,
    input logic out_rd_en,
    input logic out_wr_en,

    input logic                          tok_valid,
    input logic                          tok_ready,
    input bdg_tok_kind_e                 tok_kind,
    input bdg_cw_t                       tok_cw,
    input logic                          ldp_rel_valid,
    input logic                          ldp_rel_ready,
    input logic          [BANK_ID_W-1:0] ldp_rel_bank,
    input logic                          out_rel_valid,
    input logic                          out_rel_ready,
    input logic          [BANK_ID_W-1:0] out_rel_bank
);

  typedef enum logic [1:0] {
    OWN_LLR,
    OWN_LDP,
    OWN_OUT
  } owner_e;

  owner_e [BANKS-1:0] owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        owner[b] <= OWN_LLR;
      end
    end else begin
      if (tok_valid && tok_ready && tok_kind == TOK_CW) begin
        owner[tok_cw.bank] <= OWN_LDP;
      end
      if (ldp_rel_valid && ldp_rel_ready) begin
        owner[ldp_rel_bank] <= OWN_OUT;
      end
      if (out_rel_valid && out_rel_ready) begin
        owner[out_rel_bank] <= OWN_LLR;
      end
    end
  end

  // Banks the output unit owns, in the order the decoder released them
  logic [2:0][BANK_ID_W-1:0] out_queue;
  logic [1:0] out_count;
  logic out_push;
  logic out_pop;

  assign out_push = ldp_rel_valid && ldp_rel_ready;
  assign out_pop  = out_rel_valid && out_rel_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
    end else begin
      out_count <= out_count + 2'(out_push) - 2'(out_pop);
      if (out_pop) begin
        out_queue[0] <= out_queue[1];
        out_queue[1] <= out_queue[2];
      end
      if (out_push) begin
        out_queue[out_count-2'(out_pop)] <= ldp_rel_bank;
      end
    end
  end

  // Port requests of each bank's owner, one clock back
  logic [BANKS-1:0] owner_rd_q;
  logic [BANKS-1:0] owner_wr_q;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    for (int b = 0; b < BANKS; b++) begin
      owner_rd_q[b] <= (ldp_rd_en && owner[b] == OWN_LDP)
          || (out_rd_en && out_count != '0 && out_queue[0] == BANK_ID_W'(b));
      owner_wr_q[b] <= (ldp_wr_en && owner[b] == OWN_LDP)
          || (out_wr_en && out_count != '0 && out_queue[0] == BANK_ID_W'(b))
          || (fill_wr_en && owner[b] == OWN_LLR && fill_ptr == BANK_ID_W'(b));
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Hand-overs name a bank of the right owner
  cw_from_llr :
  assert property (tok_valid && tok_kind == TOK_CW |-> owner[tok_cw.bank] == OWN_LLR);
  ldp_release_owned :
  assert property (ldp_rel_valid |-> owner[ldp_rel_bank] == OWN_LDP);
  out_release_owned :
  assert property (out_rel_valid |-> owner[out_rel_bank] == OWN_OUT);

  // The bank state names the owner
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    state_ldp :
    assert property ((owner[b] == OWN_LDP) == (state[b] == BANK_DECODING));
    state_out :
    assert property ((owner[b] == OWN_OUT)
                     == (state[b] == BANK_DECODED || state[b] == BANK_DRAINING));
    state_llr :
    assert property ((owner[b] == OWN_LLR)
                     == (state[b] == BANK_FREE || state[b] == BANK_FILLING || state[b] == BANK_FULL));

    // The output unit reaches exactly the oldest bank it owns
    drain_oldest :
    assert property ((state[b] == BANK_DRAINING)
                     == (out_count != '0 && out_queue[0] == BANK_ID_W'(b)));

    // Every RAM access of a bank comes from its owner
    ram_rd_from_owner :
    assert property (rst_n_q |-> ram_rd_en[b] == owner_rd_q[b]);
    ram_wr_from_owner :
    assert property (rst_n_q |-> ram_wr_en[b] == owner_wr_q[b]);
  end

  fill_owned :
  assert property (fill_wr_en |-> owner[fill_ptr] == OWN_LLR);

endmodule
