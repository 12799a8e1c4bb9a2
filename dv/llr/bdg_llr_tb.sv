// LLR unit testbench: demapper link driver, a stand-in decoder and drain on
// the two bank ports, and a scoreboard against the fill model
module bdg_llr_tb;
  import bdg_pkg::*;
  import bdg_codes_pkg::*;
  import bdg_llr_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;

  bdg_link_if #(.DATA_W(LLR_W)) link ();
  bdg_tok_if tok ();
  bdg_bank_if ldp_bank ();
  bdg_bank_if out_bank ();
  bdg_free_if ldp_rel ();
  bdg_free_if out_rel ();

  bdg_llr dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_link    (link),
      .dec_tok    (tok),
      .ldp_bank   (ldp_bank),
      .out_bank   (out_bank),
      .ldp_release(ldp_rel),
      .out_release(out_rel)
  );

  // Test settings
  string test_name;
  int    bursts;
  int    decode_delay;
  int    drain_delay;
  int    tok_stall;
  int    gap_pct;

  // Scoreboard
  int checks;
  int errors;
  int cycle;
  int expected_bank;
  int held;
  int max_held;
  int bursts_done;
  int cw_done;
  int truncated_seen;

  llr_burst sent_q[$];
  llr_burst dec_q[$];
  typedef struct {
    int bank;
    int burst;
    int cw;
    int words;
  } drain_job_t;
  drain_job_t drain_q[$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES)
      $fatal(
          1,
          "watchdog: %0d cycles, %0d bursts and %0d codewords done, %0d held, state %0d",
          cycle,
          bursts_done,
          cw_done,
          held,
          dut.state
      );
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic logic [BANK_DATA_W-1:0] signature(int burst, int cw, int addr);
    logic [BANK_DATA_W-1:0] value;
    for (int j = 0; j < LANES; j++) value[10*j+:10] = 10'(burst * 131 + cw * 17 + addr * 3 + j);
    return value;
  endfunction

  // Link driver. Each descriptor is followed by one idle clock, which the
  // unit needs anyway to pass the token on, so no valid is set and cleared in
  // one time step.
  task automatic drive_burst(llr_burst burst);
    int sent;
    int limit;
    link.desc_valid <= 1'b1;
    link.desc <= burst.desc(DESC_START);
    @(posedge clk);
    while (!link.desc_ready) @(posedge clk);
    link.desc_valid <= 1'b0;
    @(posedge clk);
    limit = (burst.cut_at < 0) ? burst.total_llrs() : burst.cut_at;
    sent  = 0;
    for (int k = 0; k < burst.codewords && !burst.skip; k++) begin
      for (int n = 0; n < burst.llr[k].size(); n++) begin
        if (sent >= limit) break;
        while ($urandom_range(
            0, 99
        ) < gap_pct) begin
          link.valid <= 1'b0;
          @(posedge clk);
        end
        link.valid <= 1'b1;
        link.data <= LLR_W'(burst.llr[k][n]);
        link.burst_id <= BURST_ID_W'(burst.id);
        @(posedge clk);
        while (!link.ready) @(posedge clk);
        sent++;
      end
    end
    link.valid <= 1'b0;
    link.desc_valid <= 1'b1;
    link.desc <= burst.desc(DESC_END);
    @(posedge clk);
    while (!link.desc_ready) @(posedge clk);
    link.desc_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic driver();
    forever begin
      llr_burst burst;
      while (sent_q.size() == 0) @(posedge clk);
      burst = sent_q[0];
      drive_burst(burst);
      void'(sent_q.pop_front());
    end
  endtask

  // Read words 0 to count - 1, checking each against expected, data two
  // clocks after the request
  task automatic read_check(bit use_out, int count, logic [BANK_DATA_W-1:0] expected[],
                            string what);
    for (int a = 0; a < count + 2; a++) begin
      @(posedge clk);
      if (use_out) begin
        out_bank.rd_en   <= (a < count);
        out_bank.rd_addr <= BANK_ADDR_W'(a);
      end else begin
        ldp_bank.rd_en   <= (a < count);
        ldp_bank.rd_addr <= BANK_ADDR_W'(a);
      end
      @(negedge clk);
      if (a >= 2) begin
        logic [BANK_DATA_W-1:0] seen;
        seen = use_out ? out_bank.rd_data : ldp_bank.rd_data;
        check(seen === expected[a-2], $sformatf(
              "%s word %0d: expected %h seen %h", what, a - 2, expected[a-2], seen));
      end
    end
  endtask

  // Stand-in decoder: checks the token stream and the filled words, writes a
  // signature over the bank and releases it
  task automatic take_token(output bdg_tok_kind_e kind, output bdg_desc_t desc, output bdg_cw_t cw);
    @(posedge clk);
    while ($urandom_range(0, 99) < tok_stall) @(posedge clk);
    tok.ready <= 1'b1;
    @(negedge clk);
    while (!tok.valid) @(negedge clk);
    kind = tok.kind;
    desc = tok.desc;
    cw   = tok.cw;
    @(posedge clk);
    tok.ready <= 1'b0;
  endtask

  task automatic decoder();
    forever begin
      llr_burst burst;
      bdg_tok_kind_e kind;
      bdg_desc_t desc;
      bdg_cw_t cw;
      int first_truncated;
      take_token(kind, desc, cw);
      while (dec_q.size() == 0) @(posedge clk);
      burst = dec_q[0];
      check(kind == TOK_START && desc.kind == DESC_START && desc.burst_id == burst.id, $sformatf(
            "burst %0d: first token kind %0d id %0d", burst.id, kind, desc.burst_id));
      first_truncated = burst.codewords;
      if (burst.cut_at >= 0) first_truncated = burst.cut_at / burst.llrs_per_cw();
      for (int k = 0; k < burst.codewords && !burst.skip; k++) begin
        logic [BANK_DATA_W-1:0] words[];
        logic [BANK_DATA_W-1:0] sig[];
        int count;
        take_token(kind, desc, cw);
        check(
            kind == TOK_CW && cw.cw_index == k && cw.bank == expected_bank &&
                  desc.burst_id == burst.id,
            $sformatf(
            "burst %0d cw %0d: token kind %0d index %0d bank %0d (expected bank %0d)",
            burst.id,
            k,
            kind,
            cw.cw_index,
            cw.bank,
            expected_bank
            ));
        check(cw.truncated == (k >= first_truncated), $sformatf(
              "burst %0d cw %0d: truncated %0d", burst.id, k, cw.truncated));
        if (cw.truncated) truncated_seen++;
        expected_bank = (expected_bank + 1) % BANKS;
        held++;
        if (held > max_held) max_held = held;
        llr_fill_model::expected_words(burst, k, words);
        count = words.size();
        read_check(1'b0, count, words, $sformatf("burst %0d cw %0d fill", burst.id, k));

        // Signature over the bank, then a read in the clock after the last write
        sig = new[count];
        for (int a = 0; a < count; a++) begin
          sig[a] = signature(burst.id, k, a);
          @(posedge clk);
          ldp_bank.wr_en   <= 1'b1;
          ldp_bank.wr_addr <= BANK_ADDR_W'(a);
          ldp_bank.wr_data <= sig[a];
          ldp_bank.rd_en   <= (a == count - 1);
          ldp_bank.rd_addr <= BANK_ADDR_W'(a);
        end
        @(posedge clk);
        ldp_bank.wr_en   <= 1'b0;
        ldp_bank.rd_en   <= 1'b1;
        ldp_bank.rd_addr <= BANK_ADDR_W'(count - 1);
        @(posedge clk);
        ldp_bank.rd_en <= 1'b0;
        @(negedge clk);
        check(ldp_bank.rd_data !== sig[count-1], $sformatf(
              "burst %0d cw %0d: read in the write's clock saw the new word", burst.id, k));
        @(negedge clk);
        check(ldp_bank.rd_data === sig[count-1], $sformatf(
              "burst %0d cw %0d: read after the write saw %h", burst.id, k, ldp_bank.rd_data));

        repeat ($urandom_range(0, decode_delay)) @(posedge clk);
        ldp_rel.valid <= 1'b1;
        ldp_rel.bank  <= cw.bank;
        @(posedge clk);
        while (!ldp_rel.ready) @(posedge clk);
        ldp_rel.valid <= 1'b0;
        drain_q.push_back('{bank: cw.bank, burst: burst.id, cw: k, words: count});
      end
      take_token(kind, desc, cw);
      check(
          kind == TOK_END && desc.kind == DESC_END && desc.burst_id == burst.id &&
                desc.res.snr_pay == 16'(burst.id * 7 + 1),
          $sformatf("burst %0d: last token kind %0d id %0d", burst.id, kind, desc.burst_id));
      void'(dec_q.pop_front());
      bursts_done++;
    end
  endtask

  // Stand-in output unit: reads the signature back and frees the bank
  task automatic drain();
    forever begin
      drain_job_t job;
      logic [BANK_DATA_W-1:0] sig[];
      while (drain_q.size() == 0) @(posedge clk);
      job = drain_q.pop_front();
      repeat ($urandom_range(0, drain_delay)) @(posedge clk);
      sig = new[job.words];
      foreach (sig[a]) sig[a] = signature(job.burst, job.cw, a);
      read_check(1'b1, job.words, sig, $sformatf("burst %0d cw %0d drain", job.burst, job.cw));
      @(posedge clk);
      out_rel.valid <= 1'b1;
      out_rel.bank  <= BANK_ID_W'(job.bank);
      @(posedge clk);
      while (!out_rel.ready) @(posedge clk);
      out_rel.valid <= 1'b0;
      held--;
      cw_done++;
    end
  endtask

  task automatic idle_ports();
    link.valid <= 1'b0;
    link.desc_valid <= 1'b0;
    link.data <= '0;
    link.burst_id <= '0;
    link.desc <= '0;
    tok.ready <= 1'b0;
    ldp_bank.rd_en <= 1'b0;
    ldp_bank.wr_en <= 1'b0;
    ldp_bank.rd_addr <= '0;
    ldp_bank.wr_addr <= '0;
    ldp_bank.wr_data <= '0;
    out_bank.rd_en <= 1'b0;
    out_bank.wr_en <= 1'b0;
    out_bank.rd_addr <= '0;
    out_bank.wr_addr <= '0;
    out_bank.wr_data <= '0;
    ldp_rel.valid <= 1'b0;
    ldp_rel.bank <= '0;
    out_rel.valid <= 1'b0;
    out_rel.bank <= '0;
  endtask

  task automatic queue_bursts(int count, int first_id, bit truncate);
    for (int b = 0; b < count; b++) begin
      llr_burst burst;
      burst = new();
      if (b == 1) begin
        // One burst in the shipped rate-4/5, 1,024-bit geometry
        burst.randomize_burst(first_id + b, 1, 2, 2);
        burst.skip = 1'b0;
        burst.lift_m = CODE_LIFT_M[6];
        burst.cols = CODE_COLS[6];
        burst.punct_mask = CODE_PUNCT_MASK[6];
        burst.fill_llrs();
      end else begin
        burst.randomize_burst(first_id + b, 4, 10, 4);
      end
      if (truncate && !burst.skip && $urandom_range(0, 1) == 1)
        burst.cut_at = $urandom_range(0, burst.total_llrs() - 1);
      sent_q.push_back(burst);
      dec_q.push_back(burst);
      if ($test$plusargs("verbose"))
        $display(
            "burst %0d: skip %0d C %0d m %0d cols %0d punct %h cut %0d",
            burst.id,
            burst.skip,
            burst.codewords,
            burst.lift_m,
            burst.cols,
            burst.punct_mask,
            burst.cut_at
        );
    end
  endtask

  // Codeword counts past four bits: 40, 63 and a 63-codeword burst cut in its
  // 51st codeword, all with two column blocks of one word
  task automatic queue_many();
    int counts[3] = '{40, 63, 63};
    foreach (counts[b]) begin
      llr_burst burst;
      burst = new();
      burst.randomize_burst(b, 1, 2, 1);
      burst.skip = 1'b0;
      burst.codewords = counts[b];
      burst.fill_llrs();
      if (b == 2) burst.cut_at = 50 * burst.llrs_per_cw() + 37;
      sent_q.push_back(burst);
      dec_q.push_back(burst);
    end
  endtask

  // Cuts at the edges of a codeword: no LLR at all, one LLR short of codeword
  // 1, exactly after codeword 1 (in air order the next LLR would be codeword
  // 2's first), one LLR into codeword 2, and one LLR short of the burst. Every
  // burst has three codewords whose last column block is punctured, so a cut
  // after a codeword's last transmitted LLR leaves that codeword whole.
  task automatic queue_edges();
    int cuts[5] = '{0, 2, 2, 2, 3};
    int offsets[5] = '{0, -1, 0, 1, -1};
    // Codewords that must come out flagged, written out per cut
    int first_flagged[5] = '{0, 1, 2, 2, 2};
    foreach (cuts[b]) begin
      llr_burst burst;
      burst = new();
      burst.randomize_burst(b, 2, 4, 1);
      burst.skip = 1'b0;
      burst.codewords = 3;
      burst.cols = 4;
      burst.punct_mask = '0;
      burst.punct_mask[3] = 1'b1;
      burst.fill_llrs();
      burst.cut_at = cuts[b] * burst.llrs_per_cw() + offsets[b];
      if (burst.cut_at / burst.llrs_per_cw() != first_flagged[b])
        check(0, $sformatf(
              "edge cut %0d lands in codeword %0d", b, burst.cut_at / burst.llrs_per_cw()));
      sent_q.push_back(burst);
      dec_q.push_back(burst);
    end
  endtask

  // Reset with every port checked closed, then a START in the first clock after
  task automatic apply_reset(int clocks);
    expected_bank = 0;
    held = 0;
    rst_n <= 1'b0;
    idle_ports();
    for (int k = 0; k < clocks; k++) begin
      @(negedge clk);
      check(!link.ready && !link.desc_ready && !tok.valid && !ldp_rel.ready && !out_rel.ready,
            "a port is open during reset");
    end
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic run_phase(int count, int first_id, bit truncate, int stop_after, bit many = 1'b0);
    sent_q.delete();
    dec_q.delete();
    drain_q.delete();
    if (many) queue_many();
    else if (test_name == "trunc_edges") queue_edges();
    else queue_bursts(count, first_id, truncate);
    fork
      driver();
      decoder();
      drain();
      begin
        if (stop_after > 0) begin
          // Stop on an LLR being taken, so the reset lands in mid-fill
          repeat (stop_after) @(posedge clk);
          @(negedge clk);
          while (!(link.valid && link.ready)) @(negedge clk);
          @(posedge clk);
        end else begin
          while (!(bursts_done == count + first_id && drain_q.size() == 0 && held == 0))
          @(posedge clk);
          repeat (20) @(posedge clk);
        end
      end
    join_any
    disable fork;
  endtask

  initial begin
    checks = 0;
    errors = 0;
    max_held = 0;
    bursts_done = 0;
    cw_done = 0;
    truncated_seen = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fill";
    bursts = 12;
    decode_delay = 4;
    drain_delay = 4;
    tok_stall = 10;
    gap_pct = 10;
    if (test_name == "owner") begin
      decode_delay = 400;
      drain_delay = 900;
      gap_pct = 0;
      tok_stall = 0;
    end

    expected_bank = 0;
    held = 0;
    rst_n = 1'b0;
    idle_ports();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "fill", "owner": begin
        run_phase(bursts, 0, 1'b0, 0);
        check(bursts_done == bursts, $sformatf("%0d of %0d bursts done", bursts_done, bursts));
      end
      "many": begin
        run_phase(3, 0, 1'b0, 0, 1'b1);
        check(bursts_done == 3 && cw_done == 166, $sformatf(
              "%0d of 3 bursts and %0d of 166 codewords done", bursts_done, cw_done));
        check(truncated_seen == 13, $sformatf("%0d of 13 codewords truncated", truncated_seen));
      end
      "trunc": begin
        run_phase(bursts, 0, 1'b1, 0);
        check(truncated_seen > 0, "no codeword was truncated");
      end
      "trunc_edges": begin
        // Flagged codewords per cut: 3, 2, 1, 1 and 1
        run_phase(5, 0, 1'b0, 0);
        check(bursts_done == 5 && cw_done == 15, $sformatf(
              "%0d of 5 bursts and %0d of 15 codewords done", bursts_done, cw_done));
        check(truncated_seen == 8, $sformatf("%0d of 8 codewords truncated", truncated_seen));
      end
      "reset": begin
        // Reset in mid-fill, then a clean run starting in the first clock after
        run_phase(bursts, 0, 1'b0, 3000);
        check(cw_done > 0 || bursts_done > 0, "nothing finished before the reset");
        apply_reset(16);
        bursts_done = 0;
        run_phase(4, 0, 1'b0, 0);
        check(bursts_done == 4, $sformatf("%0d of 4 bursts after reset", bursts_done));
        run_phase(2, 100, 1'b0, 700);
        apply_reset(3);
        bursts_done = 100;
        run_phase(3, 100, 1'b0, 0);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (test_name == "owner")
      check(max_held == BANKS, $sformatf("at most %0d banks held", max_held));

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
