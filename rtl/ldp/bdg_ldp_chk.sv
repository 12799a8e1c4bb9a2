// Decoder checker
module bdg_ldp_chk
  import bdg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tokens
    input logic          in_valid,
    input logic          in_ready,
    input bdg_tok_kind_e in_kind,
    input bdg_cw_t       in_cw,
    input logic          out_valid,
    input logic          out_ready,
    input bdg_tok_kind_e out_kind,
    input bdg_cw_t       out_cw,

    // Bank port
    input logic                   rd_en,
    input logic [BANK_ADDR_W-1:0] rd_addr,
    input logic                   wr_en,
    input logic [BANK_ADDR_W-1:0] wr_addr,

    // Release
    input logic                 rel_valid,
    input logic                 rel_ready,
    input logic [BANK_ID_W-1:0] rel_bank,

    // Code table port
    input logic code_req_valid,
    input logic code_req_ready,
    input logic code_req_write,
    input logic code_rsp_valid,

    // Internals
    input logic [5:0] iter_cap,
    input logic [6:0] q_credit,
    input logic [3:0] res_credit,
    input logic       chk_rd
);

  localparam int WORDS = 1 << BANK_ADDR_W;

  logic [    WORDS-1:0] shadow;
  logic                 owning;
  logic [BANK_ID_W-1:0] owned_bank;
  logic                 sw_read_taken;
  logic                 chk_rd_prev;

  // Words read and not yet written back, tracked at the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      if (wr_en) shadow[wr_addr] <= 1'b0;
      if (rd_en) shadow[rd_addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owning     <= 1'b0;
      owned_bank <= '0;
    end else begin
      if (in_valid && in_ready && in_kind == TOK_CW) begin
        owning     <= 1'b1;
        owned_bank <= in_cw.bank;
      end
      if (rel_valid && rel_ready) begin
        owning <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sw_read_taken <= 1'b0;
      chk_rd_prev   <= 1'b0;
    end else begin
      chk_rd_prev   <= chk_rd;
      sw_read_taken <= code_req_valid && code_req_ready && !code_req_write;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_kind) && $stable(out_cw));
  a_rel_hold :
  assert property (rel_valid && !rel_ready |=> rel_valid && $stable(rel_bank));
  a_rsp_after_read :
  assert property (code_rsp_valid == sw_read_taken);

  // Hazard rule: no read of a word whose write is in flight
  a_no_raw :
  assert property (rd_en |-> !shadow[rd_addr]);
  a_write_after_read :
  assert property (wr_en |-> shadow[wr_addr]);
  a_all_written :
  assert property (rel_valid |-> shadow == '0);

  // One owner: the bank is touched only between the CW token and the release
  a_owner_only :
  assert property (rd_en || wr_en |-> owning);
  a_release_own :
  assert property (rel_valid |-> owning && rel_bank == owned_bank);
  a_no_token_while_owning :
  assert property (in_valid && in_ready |-> !owning);

  // Results
  a_cw_bank :
  assert property (out_valid && out_kind == TOK_CW |-> out_cw.bank == owned_bank);
  a_iterations :
  assert property (out_valid && out_kind == TOK_CW |->
      out_cw.iterations >= 6'd1 && out_cw.iterations <= iter_cap);

  // Internal credits and the single-port check RAM
  a_q_credit :
  assert property (q_credit <= 7'd64);
  a_res_credit :
  assert property (res_credit <= 4'd8);
  a_chk_spacing :
  assert property (chk_rd |-> !chk_rd_prev);

  c_stall :
  cover property (owning && !rd_en && !wr_en);
  c_cap :
  cover property (out_valid && out_kind == TOK_CW && !out_cw.parity_ok);

endmodule
