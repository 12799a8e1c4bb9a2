// Decoder checker
module bdg_ldp_chk
  import bdg_pkg::*;
#(
    // The FIFO depths are local to the sequencer and core, so they can't be
    // passed through the bind. A mismatch fails a_q_credit_sum and
    // a_res_credit_sum at the first clock out of reset.
    parameter int EDGE_DEPTH = 4,
    parameter int Q_DEPTH = 64,
    parameter int RES_DEPTH = 8,
    parameter int BANK_DEPTH = BANK_WORDS,
    parameter int CHK_DEPTH = MAX_ROWS_FMT * MAX_LIFT
) (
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
    input logic [$clog2(Q_DEPTH):0] q_credit,
    input logic [$clog2(RES_DEPTH):0] res_credit,
    input logic chk_rd,
    input logic chk_en,
    input logic [$clog2(CHK_DEPTH)-1:0] chk_addr,

    // Edge FIFO
    input logic edge_push,
    input logic edge_pop,
    input logic [$clog2(EDGE_DEPTH):0] edge_count,

    // Q FIFO
    input logic issue,
    input logic issue_first,
    input logic [6:0] tag_valid,
    input logic q_write,
    input logic q_read,
    input logic [$clog2(Q_DEPTH)-1:0] q_wr_ptr,
    input logic [$clog2(Q_DEPTH)-1:0] q_rd_ptr,

    // Result FIFO
    input logic res_write,
    input logic res_read,
    input logic [$clog2(RES_DEPTH):0] res_count,
    input logic [$clog2(RES_DEPTH)-1:0] res_wr_ptr,
    input logic [$clog2(RES_DEPTH)-1:0] res_rd_ptr
);

  localparam int WORDS = 1 << BANK_ADDR_W;
  localparam int Q_PTR_W = $clog2(Q_DEPTH);
  localparam int RES_PTR_W = $clog2(RES_DEPTH);

  logic [    WORDS-1:0] shadow;
  logic                 owning;
  logic [BANK_ID_W-1:0] owned_bank;
  logic                 sw_read_taken;
  logic                 chk_rd_prev;
  logic [    Q_PTR_W:0] q_used;
  logic [  RES_PTR_W:0] res_open;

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

  // Q entries written and not yet read, and sub-blocks issued without a result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_used   <= '0;
      res_open <= '0;
    end else begin
      q_used   <= q_used + (Q_PTR_W + 1)'(q_write) - (Q_PTR_W + 1)'(q_read);
      res_open <= res_open + (RES_PTR_W + 1)'(issue && issue_first) - (RES_PTR_W + 1)'(res_write);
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

  // Bank addresses stay inside the bank, also for a broken code table
  a_rd_in_bank :
  assert property (rd_en |-> rd_addr < BANK_ADDR_W'(BANK_DEPTH));
  a_wr_in_bank :
  assert property (wr_en |-> wr_addr < BANK_ADDR_W'(BANK_DEPTH));

  // Check RAM addresses stay inside the layers that it holds
  a_chk_in_ram :
  assert property (chk_en |-> int'(chk_addr) < CHK_DEPTH);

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
  assert property (q_credit <= (Q_PTR_W + 1)'(Q_DEPTH));
  a_res_credit :
  assert property (res_credit <= (RES_PTR_W + 1)'(RES_DEPTH));
  a_chk_spacing :
  assert property (chk_rd |-> !chk_rd_prev);

  // Edge FIFO
  a_edge_bound :
  assert property (edge_count <= ($clog2(EDGE_DEPTH) + 1)'(EDGE_DEPTH));
  a_edge_overflow :
  assert property (edge_push && !edge_pop |-> edge_count < ($clog2(EDGE_DEPTH) + 1)'(EDGE_DEPTH));
  a_edge_underflow :
  assert property (edge_pop |-> edge_count != '0);

  // Q FIFO: a credit is taken at issue and comes back when the second pass
  // reads the entry, which is written seven clocks after issue
  a_q_bound :
  assert property (q_used <= (Q_PTR_W + 1)'(Q_DEPTH));
  a_q_underflow :
  assert property (q_read |-> q_used != '0);
  a_q_pointers :
  assert property (Q_PTR_W'(q_wr_ptr - q_rd_ptr) == q_used[Q_PTR_W-1:0]);
  a_q_credit_sum :
  assert property (32'(q_credit) + $countones(tag_valid) + 32'(q_used) == Q_DEPTH);

  // Result FIFO: a credit is taken when the first edge of a sub-block issues
  a_res_bound :
  assert property (res_count <= (RES_PTR_W + 1)'(RES_DEPTH));
  a_res_underflow :
  assert property (res_read |-> res_count != '0);
  a_res_pointers :
  assert property (RES_PTR_W'(res_wr_ptr - res_rd_ptr) == res_count[RES_PTR_W-1:0]);
  a_res_credit_sum :
  assert property (32'(res_credit) + 32'(res_open) + 32'(res_count) == RES_DEPTH);

  c_stall :
  cover property (owning && !rd_en && !wr_en);
  c_cap :
  cover property (out_valid && out_kind == TOK_CW && !out_cw.parity_ok);

endmodule
