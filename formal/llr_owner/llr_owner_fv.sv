// Each LLR bank has exactly one owner: the LLR unit until the bank goes out
// in a CW token, the decoder until it releases it, and the output unit until
// its own release. The bank's RAM ports must follow that owner.
module llr_owner_fv
  import bdg_pkg::*;
#(
    parameter int MAX_Z = 128,
    parameter int MAX_COLS = 3,
    parameter int MAX_LIFT_M = 2,
    parameter int MAX_CW = 3
) (
    input logic clk,
    input logic rst_n,

    // LLR link source choices
    input logic                  src_offer,
    input logic                  src_end,
    input logic                  src_skip,
    input logic [CW_INDEX_W-1:0] src_codewords,
    input logic [    COLS_W-1:0] src_cols,
    input logic [    LIFT_W-1:0] src_lift_m,
    input logic [           2:0] src_punct,

    // Decoder and output unit choices
    input logic dec_ready,
    input logic dec_rd_en,
    input logic dec_wr_en,
    input logic dec_release,
    input logic out_rd_en,
    input logic out_wr_en,
    input logic out_release
);

  bdg_link_if #(.DATA_W(LLR_W)) in_link ();
  bdg_tok_if dec_tok ();
  bdg_bank_if ldp_bank ();
  bdg_bank_if out_bank ();
  bdg_free_if ldp_release ();
  bdg_free_if out_release_if ();

  bdg_llr #(
      .MAX_Z   (MAX_Z),
      .MAX_COLS(MAX_COLS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_link    (in_link),
      .dec_tok    (dec_tok),
      .ldp_bank   (ldp_bank),
      .out_bank   (out_bank),
      .ldp_release(ldp_release),
      .out_release(out_release_if)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // LLR link source: START, any number of LLRs, END
  typedef enum logic [1:0] {
    SRC_START,
    SRC_DATA,
    SRC_END
  } src_e;

  src_e src_phase;
  logic src_data_held;
  logic src_desc_held;

  always_comb begin
    in_link.desc = '0;
    in_link.desc.skip = src_skip;
    in_link.desc.modcod.codewords = src_codewords;
    in_link.desc.modcod.cols = src_cols;
    in_link.desc.modcod.lift_m = src_lift_m;
    in_link.desc.modcod.punct_mask = MAX_COLS_FMT'(src_punct);
    in_link.desc.kind = (src_phase == SRC_END) ? DESC_END : DESC_START;
    in_link.desc_valid = rst_n && src_offer && (src_phase != SRC_DATA);
    in_link.valid = rst_n && src_offer && (src_phase == SRC_DATA) && !src_end;
    in_link.data = '0;
    in_link.burst_id = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_phase <= SRC_START;
    end else begin
      case (src_phase)
        SRC_START: begin
          if (in_link.desc_valid && in_link.desc_ready) begin
            src_phase <= SRC_DATA;
          end
        end
        SRC_DATA: begin
          if (src_offer && src_end) begin
            src_phase <= SRC_END;
          end
        end
        default: begin
          if (in_link.desc_valid && in_link.desc_ready) begin
            src_phase <= SRC_START;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    src_data_held <= rst_n && in_link.valid && !in_link.ready;
    src_desc_held <= rst_n && in_link.desc_valid && !in_link.desc_ready;
  end

  // Previous-clock copies for the hold rules
  logic src_skip_q;
  logic [CW_INDEX_W-1:0] src_codewords_q;
  logic [COLS_W-1:0] src_cols_q;
  logic [LIFT_W-1:0] src_lift_m_q;
  logic [2:0] src_punct_q;

  always_ff @(posedge clk) begin
    src_skip_q <= src_skip;
    src_codewords_q <= src_codewords;
    src_cols_q <= src_cols;
    src_lift_m_q <= src_lift_m;
    src_punct_q <= src_punct;
  end

  // Decoder: one bank at a time, from its CW token to its release
  logic dec_holds;
  logic [BANK_ID_W-1:0] dec_bank;
  logic tok_take;

  assign dec_tok.ready = rst_n && dec_ready && !dec_holds;
  assign tok_take = dec_tok.valid && dec_tok.ready;
  assign ldp_release.valid = rst_n && dec_holds && dec_release;
  assign ldp_release.bank = dec_bank;
  // Requests may come while the port owns no bank, and must then be ignored
  assign ldp_bank.rd_en = rst_n && dec_rd_en;
  assign ldp_bank.wr_en = rst_n && dec_wr_en;
  assign ldp_bank.rd_addr = '0;
  assign ldp_bank.wr_addr = '0;
  assign ldp_bank.wr_data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_holds <= 1'b0;
      dec_bank  <= '0;
    end else if (tok_take && dec_tok.kind == TOK_CW) begin
      dec_holds <= 1'b1;
      dec_bank  <= dec_tok.cw.bank;
    end else if (ldp_release.valid && ldp_release.ready) begin
      dec_holds <= 1'b0;
    end
  end

  // Output unit: the banks the decoder released, drained in that order
  logic [2:0][BANK_ID_W-1:0] out_queue;
  logic [1:0] out_count;

  assign out_release_if.valid = rst_n && (out_count != '0) && out_release;
  assign out_release_if.bank = out_queue[0];
  assign out_bank.rd_en = rst_n && out_rd_en;
  assign out_bank.wr_en = rst_n && out_wr_en;
  assign out_bank.rd_addr = '0;
  assign out_bank.wr_addr = '0;
  assign out_bank.wr_data = '0;

  logic out_pop;
  logic out_push;

  assign out_pop  = out_release_if.valid && out_release_if.ready;
  assign out_push = ldp_release.valid && ldp_release.ready;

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
        out_queue[out_count-2'(out_pop)] <= dec_bank;
      end
    end
  end

  // Owner of every bank as the unit boundary tells it
  typedef enum logic [1:0] {
    OWN_LLR,
    OWN_LDP,
    OWN_OUT
  } owner_e;

  owner_e [BANKS-1:0] owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= {BANKS{OWN_LLR}};
    end else begin
      if (tok_take && dec_tok.kind == TOK_CW) begin
        owner[dec_tok.cw.bank] <= OWN_LDP;
      end
      if (out_push) begin
        owner[dec_bank] <= OWN_OUT;
      end
      if (out_pop) begin
        owner[out_queue[0]] <= OWN_LLR;
      end
    end
  end

  // Environment rules
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (src_codewords <= CW_INDEX_W'(MAX_CW));
    assume (src_cols >= COLS_W'(1) && src_cols <= COLS_W'(MAX_COLS));
    assume (src_lift_m >= LIFT_W'(1) && src_lift_m <= LIFT_W'(MAX_LIFT_M));
    if (started && src_data_held) begin
      assume (src_offer && !src_end);
    end
    if (started && src_desc_held) begin
      assume (src_offer);
      assume (src_skip == src_skip_q && src_codewords == src_codewords_q);
      assume (src_cols == src_cols_q && src_lift_m == src_lift_m_q && src_punct == src_punct_q);
    end
  end

  // Bank states inside the LLR unit
  bdg_bank_state_e [BANKS-1:0] state;
  logic [BANK_ID_W-1:0] drain_ptr;
  logic [BANK_ID_W-1:0] fill_ptr;
  logic fill_wr_en;
  logic [BANKS-1:0] ram_rd_en;
  logic [BANKS-1:0] ram_wr_en;
  logic [BANKS-1:0] ldp_rd_q;
  logic [BANKS-1:0] ldp_wr_q;
  logic [BANKS-1:0] out_rd_q;
  logic [BANKS-1:0] out_wr_q;
  logic [BANKS-1:0] fill_wr_q;

  assign state = u_dut.u_banks.state;
  assign drain_ptr = u_dut.u_banks.drain_ptr;
  assign fill_ptr = u_dut.u_banks.fill_ptr;
  assign fill_wr_en = u_dut.fill_wr_en;
  assign ram_rd_en = u_dut.u_banks.ram_rd_en;
  assign ram_wr_en = u_dut.u_banks.ram_wr_en;

  // Which owner asked for each bank's port one clock earlier
  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      ldp_rd_q[b]  <= ldp_bank.rd_en && dec_holds && dec_bank == BANK_ID_W'(b);
      ldp_wr_q[b]  <= ldp_bank.wr_en && dec_holds && dec_bank == BANK_ID_W'(b);
      out_rd_q[b]  <= out_bank.rd_en && out_count != '0 && out_queue[0] == BANK_ID_W'(b);
      out_wr_q[b]  <= out_bank.wr_en && out_count != '0 && out_queue[0] == BANK_ID_W'(b);
      fill_wr_q[b] <= fill_wr_en && owner[b] == OWN_LLR && fill_ptr == BANK_ID_W'(b);
    end
  end

  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  always_comb begin
    if (rst_n) begin
      // Releases and tokens name a bank of the right owner
      if (dec_tok.valid && dec_tok.kind == TOK_CW) begin
        assert (owner[dec_tok.cw.bank] == OWN_LLR);
        assert (state[dec_tok.cw.bank] == BANK_FULL);
      end
      if (ldp_release.valid) begin
        assert (owner[dec_bank] == OWN_LDP);
      end
      if (out_release_if.valid) begin
        assert (owner[out_queue[0]] == OWN_OUT);
      end

      // The bank state names its owner
      for (int b = 0; b < BANKS; b++) begin
        assert (state[b] <= BANK_DRAINING);
        assert ((owner[b] == OWN_LDP) == (state[b] == BANK_DECODING));
        assert ((owner[b] == OWN_OUT) == (state[b] == BANK_DECODED || state[b] == BANK_DRAINING));
        assert ((owner[b] == OWN_LLR)
                == (state[b] == BANK_FREE || state[b] == BANK_FILLING || state[b] == BANK_FULL));
      end

      // The output unit's port reaches exactly the bank it drains
      if (out_count != '0) begin
        assert (state[out_queue[0]] == BANK_DRAINING);
      end
      for (int b = 0; b < BANKS; b++) begin
        if (state[b] == BANK_DRAINING) begin
          assert (out_count != '0 && out_queue[0] == BANK_ID_W'(b));
        end
      end

      // The filler writes only a bank it owns
      if (fill_wr_en) begin
        assert (state[fill_ptr] == BANK_FILLING);
        assert (owner[fill_ptr] == OWN_LLR);
      end

      // Every RAM access comes from the bank's owner, one clock later
      if (rst_n_q) begin
        for (int b = 0; b < BANKS; b++) begin
          assert (ram_rd_en[b] == (ldp_rd_q[b] || out_rd_q[b]));
          assert (ram_wr_en[b] == (ldp_wr_q[b] || out_wr_q[b] || fill_wr_q[b]));
        end
      end
    end
  end

  // Reachability of the interesting states
  always_comb begin
    if (rst_n) begin
      cover (owner[0] == OWN_OUT && owner[1] == OWN_LDP && state[2] == BANK_FILLING);
      cover (owner == {OWN_OUT, OWN_OUT, OWN_LDP});
      cover (out_pop && out_queue[0] == BANK_ID_W'(2));
      cover (state[1] == BANK_DECODED);
    end
  end

endmodule
