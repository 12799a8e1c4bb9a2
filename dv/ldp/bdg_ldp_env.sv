// Bank model, token driver and scoreboard of the decoder testbench
`ifndef BDG_LDP_ENV_SV
`define BDG_LDP_ENV_SV

// What the decoder must leave in a bank and report for one codeword
class bdg_ldp_expect;
  int bank;
  int lift_m;
  int cols;
  int post[];
  int iterations;
  bit parity_ok;
  string name;
  longint start_cycle;

  // A code that names words past the bank has no defined result, so only the
  // token fields and an iteration count from 1 to the cap are checked
  bit past_bank;
  int cap;
endclass

class bdg_ldp_banks;

  localparam int Words = bdg_pkg::BANK_WORDS;

  virtual bdg_bank_if vif;
  virtual bdg_ldp_tb_if tb;
  bdg_rng rng;

  logic [bdg_pkg::BANK_DATA_W-1:0] mem[bdg_pkg::BANKS][Words];
  int owner;
  int owner_words;
  bit read_pending;
  logic [bdg_pkg::BANK_DATA_W-1:0] read_word;
  longint reads;
  longint writes;
  longint unowned_writes;
  int errors;
  int checks;

  function new(virtual bdg_bank_if vif, virtual bdg_ldp_tb_if tb, bdg_rng rng);
    this.vif = vif;
    this.tb = tb;
    this.rng = rng;
    owner = -1;
  endfunction

  function void fail(string text);
    errors++;
    $error("ldp bank: %s", text);
  endfunction

  function logic [bdg_pkg::BANK_DATA_W-1:0] junk();
    logic [bdg_pkg::BANK_DATA_W-1:0] word;
    for (int b = 0; b < bdg_pkg::BANK_DATA_W; b += 32) word[b+:32] = 32'(rng.next());
    return word;
  endfunction

  // LLRs in codeword bit order into the strided layout; the rest of the bank gets junk
  function void preload(int bank, int lift_m, int cols, int llr[]);
    for (int a = 0; a < Words; a++) mem[bank][a] = junk();
    for (int c = 0; c < cols; c++)
    for (int w = 0; w < lift_m; w++)
    for (int lane = 0; lane < bdg_pkg::LANES; lane++)
    mem[bank][c*lift_m+w][lane*bdg_pkg::POST_W+:bdg_pkg::POST_W] =
              bdg_pkg::POST_W'(llr[c*64*lift_m+lane*lift_m+w]);
  endfunction

  function int lane_value(int bank, int address, int lane);
    logic signed [bdg_pkg::POST_W-1:0] value;
    value = mem[bank][address][lane*bdg_pkg::POST_W+:bdg_pkg::POST_W];
    return int'(value);
  endfunction

  task run();
    bit write_now;
    int write_address;
    forever begin
      @(posedge tb.clk);
      if (!tb.rst_n) begin
        owner = -1;
        read_pending = 0;
        vif.rd_data <= junk();
        continue;
      end

      // Read data of the request two clocks back
      if (read_pending) vif.rd_data <= read_word;
      else vif.rd_data <= junk();
      read_pending = 0;

      write_now = (vif.wr_en === 1'b1);
      write_address = vif.wr_addr;
      if (vif.rd_en === 1'b1) begin
        checks++;
        reads++;
        if (vif.rd_addr >= Words) begin
          fail($sformatf("read of word %0d past the bank", vif.rd_addr));
        end else if (owner >= 0) begin
          read_pending = 1;
          read_word = mem[owner][vif.rd_addr];
        end
      end
      if (write_now) begin
        checks++;
        writes++;
        if (owner < 0) unowned_writes++;
        else if (write_address >= owner_words)
          fail($sformatf(
               "write of word %0d outside the code's %0d words", write_address, owner_words));
        else mem[owner][write_address] = vif.wr_data;
      end
    end
  endtask

endclass

class bdg_ldp_scoreboard;

  virtual bdg_tok_if in_vif;
  virtual bdg_tok_if out_vif;
  virtual bdg_free_if release_vif;
  virtual bdg_ldp_tb_if tb;
  virtual bdg_cfg_if cfg_vif;
  bdg_ldp_banks banks;
  bdg_rng rng;

  // Tokens to send, with the decode settings to hold while each CW is offered
  int send_cap[$];
  int send_norm[$];

  // Tokens to send and what must come out
  bdg_pkg::bdg_tok_kind_e send_kind[$];
  bdg_pkg::bdg_desc_t send_desc[$];
  bdg_pkg::bdg_cw_t send_cw[$];
  bdg_pkg::bdg_tok_kind_e out_kind[$];
  bdg_pkg::bdg_desc_t out_desc[$];
  bdg_pkg::bdg_cw_t out_cw[$];
  bdg_ldp_expect pending[bdg_pkg::BANKS];
  bdg_ldp_expect decoding;
  bit bank_free[bdg_pkg::BANKS];
  bit released_cw[bdg_pkg::BANKS];

  int in_gap_percent;
  int out_ready_percent;
  int release_ready_percent;
  int errors;
  int checks;
  int decoded;
  longint last_decode_cycles;
  longint in_accept_cycle;

  function new(virtual bdg_tok_if in_vif, virtual bdg_tok_if out_vif,
               virtual bdg_free_if release_vif, virtual bdg_ldp_tb_if tb,
               virtual bdg_cfg_if cfg_vif, bdg_ldp_banks banks, bdg_rng rng);
    this.cfg_vif = cfg_vif;
    this.in_vif = in_vif;
    this.out_vif = out_vif;
    this.release_vif = release_vif;
    this.tb = tb;
    this.banks = banks;
    this.rng = rng;
    in_gap_percent = 0;
    out_ready_percent = 100;
    release_ready_percent = 100;
    in_accept_cycle = -1;
    foreach (bank_free[b]) bank_free[b] = 1;
  endfunction

  function void fail(string text);
    errors++;
    $error("ldp: %s", text);
  endfunction

  function void flush();
    send_kind.delete();
    send_desc.delete();
    send_cw.delete();
    send_cap.delete();
    send_norm.delete();
    out_kind.delete();
    out_desc.delete();
    out_cw.delete();
    foreach (bank_free[b]) bank_free[b] = 1;
    decoding = null;
  endfunction

  function void send(bdg_pkg::bdg_tok_kind_e kind, bdg_pkg::bdg_desc_t desc, bdg_pkg::bdg_cw_t cw,
                     bdg_ldp_expect expect_cw, int cap = 0, int norm = 0);
    send_cap.push_back(cap);
    send_norm.push_back(norm);
    send_kind.push_back(kind);
    send_desc.push_back(desc);
    send_cw.push_back(cw);
    out_kind.push_back(kind);
    out_desc.push_back(desc);
    if (kind == bdg_pkg::TOK_CW) begin
      cw.iterations = 6'(expect_cw.iterations);
      cw.parity_ok = expect_cw.parity_ok;
      pending[cw.bank] = expect_cw;
      bank_free[cw.bank] = 0;
      released_cw[cw.bank] = 0;
    end
    out_cw.push_back(cw);
  endfunction

  // Every posterior of the code's words against the model
  function void check_bank(bdg_ldp_expect want);
    int seen;
    int wrong;
    int lift;
    lift  = 64 * want.lift_m;
    wrong = 0;
    for (int c = 0; c < want.cols; c++)
    for (int w = 0; w < want.lift_m; w++)
    for (int lane = 0; lane < bdg_pkg::LANES; lane++) begin
      checks++;
      seen = banks.lane_value(want.bank, c * want.lift_m + w, lane);
      if (seen != want.post[c*lift+lane*want.lift_m+w]) begin
        if (wrong < 4)
          fail($sformatf(
               "%s bank %0d word %0d lane %0d (bit %0d of column %0d): posterior exp %0d seen %0d",
               want.name,
               want.bank,
               c * want.lift_m + w,
               lane,
               lane * want.lift_m + w,
               c,
               want.post[c*lift+lane*want.lift_m+w],
               seen
               ));
        wrong++;
      end
    end
    if (wrong > 4) fail($sformatf("%s: %0d posteriors wrong in all", want.name, wrong));
  endfunction

  task run();
    bdg_pkg::bdg_cw_t want_cw;
    bit check_after_release;
    bdg_ldp_expect released;
    forever begin
      @(posedge tb.clk);
      if (check_after_release) begin
        if (!released.past_bank) check_bank(released);
        check_after_release = 0;
      end
      if (!tb.rst_n) begin
        present_head();
        out_vif.ready <= 1'b0;
        release_vif.ready <= 1'b0;
        continue;
      end

      // Input tokens
      if (in_vif.valid && in_vif.ready) begin
        checks++;
        in_accept_cycle = tb.cycle;
        if (send_kind[0] == bdg_pkg::TOK_CW) begin
          if (banks.owner >= 0)
            fail($sformatf(
                 "CW token for bank %0d taken while bank %0d is not released",
                 send_cw[0].bank,
                 banks.owner
                 ));
          banks.owner = send_cw[0].bank;
          decoding = pending[send_cw[0].bank];
          banks.owner_words = decoding.cols * decoding.lift_m;
          decoding.start_cycle = tb.cycle;
        end
        void'(send_kind.pop_front());
        void'(send_desc.pop_front());
        void'(send_cw.pop_front());
        void'(send_cap.pop_front());
        void'(send_norm.pop_front());
      end

      // Output tokens
      if (out_vif.valid && out_vif.ready) begin
        checks++;
        if (out_kind.size() == 0)
          fail($sformatf("token %s out with none expected", out_vif.kind.name()));
        else begin
          if (out_vif.kind != out_kind[0])
            fail($sformatf(
                 "token out: expected %s, seen %s", out_kind[0].name(), out_vif.kind.name()));
          else if (out_vif.desc !== out_desc[0])
            fail($sformatf(
                 "%s token: descriptor of burst %0d changed",
                 out_kind[0].name(),
                 out_desc[0].burst_id
                 ));
          else if (out_kind[0] == bdg_pkg::TOK_CW) begin
            if (!released_cw[out_cw[0].bank])
              fail($sformatf("CW token of bank %0d sent before its release", out_cw[0].bank));
            want_cw = out_cw[0];
            if (pending[want_cw.bank].past_bank) begin
              want_cw.iterations = out_vif.cw.iterations;
              want_cw.parity_ok  = out_vif.cw.parity_ok;
              if (out_vif.cw.iterations < 1 || out_vif.cw.iterations > pending[want_cw.bank].cap)
                fail($sformatf(
                     "CW token bank %0d (%s): %0d iterations with cap %0d",
                     want_cw.bank,
                     pending[want_cw.bank].name,
                     out_vif.cw.iterations,
                     pending[want_cw.bank].cap
                     ));
            end
            if (out_vif.cw !== want_cw)
              fail($sformatf(
                   "CW token bank %0d cw %0d (%s): expected iterations %0d parity %0d truncated %0d, seen bank %0d cw %0d iterations %0d parity %0d truncated %0d",
                   want_cw.bank,
                   want_cw.cw_index,
                   pending[want_cw.bank].name,
                   want_cw.iterations,
                   want_cw.parity_ok,
                   want_cw.truncated,
                   out_vif.cw.bank,
                   out_vif.cw.cw_index,
                   out_vif.cw.iterations,
                   out_vif.cw.parity_ok,
                   out_vif.cw.truncated
                   ));
          end
          if (out_kind[0] == bdg_pkg::TOK_CW) bank_free[out_cw[0].bank] = 1;
          void'(out_kind.pop_front());
          void'(out_desc.pop_front());
          void'(out_cw.pop_front());
        end
      end

      // Bank release
      if (release_vif.valid && release_vif.ready) begin
        checks++;
        if (decoding == null || banks.owner != release_vif.bank)
          fail($sformatf("release of bank %0d, owned bank %0d", release_vif.bank, banks.owner));
        else begin
          last_decode_cycles = tb.cycle - decoding.start_cycle;
          released = decoding;
          released_cw[banks.owner] = 1;
          check_after_release = 1;
          decoded++;
        end
        banks.owner = -1;
        decoding = null;
      end

      // Drive the next clock
      if (send_kind.size() > 0 && (in_vif.valid || rng.range(1, 100) > in_gap_percent)) begin
        in_vif.valid <= 1'b1;
        in_vif.kind <= send_kind[0];
        in_vif.desc <= send_desc[0];
        in_vif.cw <= send_cw[0];
      end else begin
        in_vif.valid <= 1'b0;
      end
      if (send_kind.size() > 0 && send_kind[0] == bdg_pkg::TOK_CW) begin
        cfg_vif.cfg.iter_cap <= 6'(send_cap[0]);
        cfg_vif.cfg.norm <= 4'(send_norm[0]);
      end else begin
        cfg_vif.cfg.iter_cap <= 6'(rng.next());
        cfg_vif.cfg.norm <= 4'(rng.next());
      end
      out_vif.ready <= (rng.range(1, 100) <= out_ready_percent);
      release_vif.ready <= (rng.range(1, 100) <= release_ready_percent);
    end
  endtask

  // Head token on the port at once, so it can be offered in the first clock after a reset
  function void present_head();
    in_vif.valid <= (send_kind.size() > 0);
    if (send_kind.size() > 0) begin
      in_vif.kind <= send_kind[0];
      in_vif.desc <= send_desc[0];
      in_vif.cw   <= send_cw[0];
      if (send_kind[0] == bdg_pkg::TOK_CW) begin
        cfg_vif.cfg.iter_cap <= 6'(send_cap[0]);
        cfg_vif.cfg.norm <= 4'(send_norm[0]);
      end
    end
  endfunction

  // Tokens already accepted are off the send queue, so the head is what is on the port
  function bit idle();
    return send_kind.size() == 0 && out_kind.size() == 0 && decoding == null;
  endfunction

endclass

`endif
