// Decoder unit testbench; the case runs from +test=NAME
module bdg_ldp_tb;
  import bdg_pkg::*;
  import bdg_ldp_tb_pkg::*;

  localparam real ClockPeriod = 2.353;
  localparam int BringupCodes = 4;

  bdg_ldp_tb_if tb ();
  bdg_tok_if in_tok ();
  bdg_tok_if out_tok ();
  bdg_bank_if bank ();
  bdg_free_if release_bank ();
  bdg_mem_if #(
      .ADDR_W(CODE_ADDR_W),
      .DATA_W($bits(bdg_circ_t))
  ) code_wr ();
  bdg_cfg_if cfg ();

  bdg_ldp dut (
      .clk         (tb.clk),
      .rst_n       (tb.rst_n),
      .in_tok      (in_tok),
      .out_tok     (out_tok),
      .bank        (bank),
      .release_bank(release_bank),
      .code_wr     (code_wr),
      .cfg         (cfg)
  );

  initial begin
    tb.clk = 1'b0;
    forever #(ClockPeriod / 2.0) tb.clk = ~tb.clk;
  end

  longint watchdog_limit = 3_000_000;
  initial tb.cycle = 0;
  always @(posedge tb.clk) begin
    tb.cycle <= tb.cycle + 1;
    if (tb.cycle > watchdog_limit) $fatal(1, "watchdog: %0d clocks without finishing", tb.cycle);
  end

  // Result FIFO written and read in the same clock
  longint result_overlaps = 0;
  always @(posedge tb.clk)
    if (tb.rst_n && dut.u_core.res_valid && dut.u_core.p2_res_read)
      result_overlaps++;

  cover property (@(posedge tb.clk) disable iff (!tb.rst_n)
    dut.u_core.res_valid && dut.u_core.p2_res_read);

  bdg_rng rng;
  bdg_ldpc_model model;
  bdg_ldpc_encoder encoder;
  bdg_ldp_banks banks;
  bdg_ldp_scoreboard scoreboard;
  bdg_ldp_code codes[$];
  int code_base[$];

  int sanity_checks;
  int sanity_errors;
  int next_bank;
  int cw_count;
  bdg_desc_t burst_desc;
  longint reset_release_cycle;
  longint table_accept_cycle;

  function automatic void sanity_fail(string text);
    sanity_errors++;
    $error("ldp: %s", text);
  endfunction

  // Code table over code_wr
  task automatic table_write(int address, bdg_circ_t word);
    longint start;
    code_wr.req_valid <= 1'b1;
    code_wr.req_write <= 1'b1;
    code_wr.req_addr  <= CODE_ADDR_W'(address);
    code_wr.req_wdata <= word;
    start = tb.cycle;
    do begin
      @(posedge tb.clk);
      if (tb.cycle - start > 1000)
        $fatal(1, "watchdog: code table write of word %0d not taken in 1000 clocks", address);
    end while (!code_wr.req_ready);
  endtask

  // Writes leave the request up so back-to-back writes need no second assignment in one step
  task automatic table_idle();
    code_wr.req_valid <= 1'b0;
    code_wr.req_write <= 1'b0;
    @(posedge tb.clk);
  endtask

  task automatic table_read(int address, output bdg_circ_t word);
    longint start;
    code_wr.req_valid <= 1'b1;
    code_wr.req_write <= 1'b0;
    code_wr.req_addr  <= CODE_ADDR_W'(address);
    start = tb.cycle;
    do begin
      @(posedge tb.clk);
      if (tb.cycle - start > 2_000_000)
        $fatal(1, "watchdog: code table read of word %0d not taken", address);
    end while (!code_wr.req_ready);
    code_wr.req_valid <= 1'b0;
    @(posedge tb.clk);
    sanity_checks++;
    if (code_wr.rsp_valid !== 1'b1)
      sanity_fail($sformatf("code table read of %0d: rsp_valid not high one clock after", address));
    word = code_wr.rsp_rdata;
  endtask

  function automatic bdg_circ_t circ_word(bdg_ldp_code code, int e);
    bdg_circ_t word;
    word.layer_end = code.circ_layer_end[e];
    word.col = COLS_W'(code.circ_col[e]);
    word.shift_div = SHIFT_DIV_W'(code.circ_shift[e] / code.lift_m);
    word.shift_mod = SHIFT_MOD_W'(code.circ_shift[e] % code.lift_m);
    return word;
  endfunction

  task automatic load_table();
    int base;
    base = 0;
    foreach (codes[k]) begin
      code_base.push_back(base);
      for (int e = 0; e < codes[k].circulants(); e++) table_write(base + e, circ_word(codes[k], e));
      base += codes[k].circulants();
    end
    table_idle();
  endtask

  task automatic add_code(bdg_ldp_code code);
    codes.push_back(code);
    code_base.push_back(code_base[$] + codes[codes.size()-2].circulants());
    for (int e = 0; e < code.circulants(); e++) table_write(code_base[$] + e, circ_word(code, e));
    table_idle();
  endtask

  function automatic bdg_desc_t random_desc(int code_index);
    bit [$bits(bdg_desc_t)-1:0] raw;
    bdg_desc_t desc;
    bdg_ldp_code code;
    code = codes[code_index];
    for (int b = 0; b < $bits(bdg_desc_t); b += 32) raw[b+:32] = 32'(rng.next());
    desc = raw;
    desc.modcod.valid = 1'b1;
    desc.modcod.lift_m = LIFT_W'(code.lift_m);
    desc.modcod.cols = COLS_W'(code.cols);
    desc.modcod.rows = ROWS_W'(code.rows);
    desc.modcod.info_cols = COLS_W'(code.info_cols);
    desc.modcod.punct_mask = code.punct_mask;
    desc.modcod.code_base = CODE_ADDR_W'(code_base[code_index]);
    desc.modcod.code_len = CODE_LEN_W'(code.circulants());
    return desc;
  endfunction

  function automatic bdg_cw_t random_cw();
    bdg_cw_t cw;
    cw = bdg_cw_t'(rng.next());
    cw.iterations = '0;
    cw.parity_ok = 1'b0;
    return cw;
  endfunction

  task automatic start_burst(int code_index);
    burst_desc = random_desc(code_index);
    burst_desc.kind = DESC_START;
    cw_count = 0;
    scoreboard.send(TOK_START, burst_desc, random_cw(), null);
  endtask

  task automatic end_burst();
    bdg_desc_t desc;
    desc = burst_desc;
    desc.kind = DESC_END;
    scoreboard.send(TOK_END, desc, random_cw(), null);
  endtask

  function automatic void random_llr(bdg_ldp_code code, ref int llr[]);
    llr = new[code.cols * code.lift()];
    foreach (llr[i]) llr[i] = code.punct_mask[i/code.lift()] ? 0 : int'(rng.range(0, 62)) - 31;
  endfunction

  // Encoder, BPSK over AWGN and 6-bit quantization at 8 steps per unit amplitude
  function automatic void noisy_llr(bdg_ldp_code code, real esn0_db, ref int llr[], ref bit cw[]);
    bit  info  [];
    real sigma;
    real y;
    int  value;
    encoder.load_code(code.lift_m, code.rows, code.cols, code.info_cols, code.punct_mask,
                      code.circ_col, code.circ_shift, code.circ_layer_end);
    info = new[code.info_cols * code.lift()];
    foreach (info[i]) info[i] = rng.bit1();
    encoder.encode(info, cw);
    sigma = $sqrt(1.0 / (2.0 * (10.0 ** (esn0_db / 10.0))));
    llr   = new[cw.size()];
    foreach (llr[i]) begin
      y = (cw[i] ? -1.0 : 1.0) + sigma * rng.gauss();
      value = int'($floor(y * 8.0 + 0.5));
      llr[i] = (value > 31) ? 31 : (value < -31) ? -31 : value;
      if (code.punct_mask[i/code.lift()]) llr[i] = 0;
    end
  endfunction

  // Settings travel with each CW token; the scoreboard drives them while it is offered
  function automatic void set_cfg(int cap, int norm);
  endfunction

  // One codeword into the next bank; returns the model's expectation
  task automatic send_cw(int code_index, int llr[], int cap, int norm, output bdg_ldp_expect want);
    bdg_ldp_code code;
    bit hard[];
    bdg_cw_t cw;
    longint start;
    code  = codes[code_index];
    start = tb.cycle;
    while (!scoreboard.bank_free[next_bank]) begin
      @(posedge tb.clk);
      if (tb.cycle - start > 2_000_000) $fatal(1, "watchdog: bank %0d never released", next_bank);
    end
    banks.preload(next_bank, code.lift_m, code.cols, llr);
    model.load_code(code.lift_m, code.rows, code.cols, code.info_cols, code.punct_mask,
                    code.circ_col, code.circ_shift, code.circ_layer_end);
    want = new();
    model.decode(llr, cap, norm, hard, want.iterations, want.parity_ok);
    want.post = model.post;
    want.bank = next_bank;
    want.lift_m = code.lift_m;
    want.cols = code.cols;
    want.name = $sformatf("%s cw %0d cap %0d norm %0d", code.name, cw_count, cap, norm);
    cw = random_cw();
    cw.bank = BANK_ID_W'(next_bank);
    cw.cw_index = CW_INDEX_W'(cw_count);
    scoreboard.send(TOK_CW, burst_desc, cw, want, cap, norm);
    cw_count++;
    next_bank = (next_bank + 1) % BANKS;
  endtask

  task automatic wait_idle(int limit = 2_000_000);
    longint start;
    start = tb.cycle;
    while (!scoreboard.idle()) begin
      @(posedge tb.clk);
      if (tb.cycle - start > limit) $fatal(1, "watchdog: decoder not idle after %0d clocks", limit);
    end
    repeat (4) @(posedge tb.clk);
  endtask

  // A whole burst of one code, with the decode settings fixed while it runs
  task automatic burst(int code_index, int count, int cap, int norm, real esn0_db, bit noisy);
    int llr[];
    bit cw[];
    bdg_ldp_expect want;
    wait_idle();
    set_cfg(cap, norm);
    start_burst(code_index);
    for (int k = 0; k < count; k++) begin
      if (noisy) noisy_llr(codes[code_index], esn0_db, llr, cw);
      else random_llr(codes[code_index], llr);
      send_cw(code_index, llr, cap, norm, want);
      $display("%s: model %0d iterations, parity %0d", want.name, want.iterations, want.parity_ok);
    end
    end_burst();
    wait_idle();
  endtask

  // Ready outputs must be low at every clock of the reset; requests from the second clock on,
  // because a request registered before the reset was seen may still show in the first one.
  task automatic reset_unit(int clocks);
    @(posedge tb.clk);
    tb.rst_n <= 1'b0;
    for (int k = 0; k < clocks; k++) begin
      @(posedge tb.clk);
      sanity_checks++;
      if (in_tok.ready !== 1'b0 || code_wr.req_ready !== 1'b0 || code_wr.rsp_valid !== 1'b0)
        sanity_fail($sformatf(
                    "reset clock %0d: in_tok.ready %b code_wr.req_ready %b rsp_valid %b",
                    k,
                    in_tok.ready,
                    code_wr.req_ready,
                    code_wr.rsp_valid
                    ));
      if (k > 0 && (out_tok.valid !== 1'b0 || release_bank.valid !== 1'b0 ||
                    bank.wr_en !== 1'b0 || bank.rd_en !== 1'b0))
        sanity_fail($sformatf(
                    "reset clock %0d: out_tok.valid %b release valid %b bank rd_en %b wr_en %b",
                    k,
                    out_tok.valid,
                    release_bank.valid,
                    bank.rd_en,
                    bank.wr_en
                    ));
    end
    scoreboard.flush();
    tb.rst_n <= 1'b1;
    reset_release_cycle = tb.cycle + 1;
    next_bank = 0;
  endtask

  string test_name;
  int frames;
  real esn0_db;
  int fer_code;

  initial begin
    bdg_ldp_code code;
    bdg_ldp_expect want;
    int llr[];
    bit cw[];
    bit hard[];
    int iterations;
    bit parity;

    tb.rst_n = 1'b0;
    in_tok.valid = 1'b0;
    code_wr.req_valid = 1'b0;
    code_wr.req_write = 1'b0;
    code_wr.req_addr = '0;
    code_wr.req_wdata = '0;
    cfg.cfg = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "dr11";
    if (!$value$plusargs("frames=%d", frames)) frames = 20;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 1.0;
    if (!$value$plusargs("code=%d", fer_code)) fer_code = 0;
    rng = new(64'h1DC0_0000 + $urandom);
    model = new();
    encoder = new();
    banks = new(bank, tb, rng);
    scoreboard = new(in_tok, out_tok, release_bank, tb, cfg, banks, rng);

    // Shipped codes first, then the bring-up codes with degree 3 layers after degree 6 ones
    for (int k = 0; k < bdg_codes_pkg::CODE_COUNT; k++) begin
      code = new();
      code.shipped(k);
      codes.push_back(code);
    end
    for (int k = 0; k < BringupCodes; k++) begin
      code = new();
      code.bringup((k < 2) ? 1 : 2, k[0]);
      codes.push_back(code);
    end

    fork
      banks.run();
      scoreboard.run();
    join_none
    repeat (4) @(posedge tb.clk);
    tb.rst_n <= 1'b1;
    @(posedge tb.clk);
    load_table();

    case (test_name)
      // Z = 64 and Z = 128, degree 3 layers after degree 6 layers
      "dr11": begin
        for (int k = 0; k < BringupCodes; k++) begin
          codes[bdg_codes_pkg::CODE_COUNT+k].describe();
          burst(bdg_codes_pkg::CODE_COUNT + k, 2, 8, 12, 0.0, 0);
          burst(bdg_codes_pkg::CODE_COUNT + k, 2, 25, 12, 2.0, 1);
        end
      end

      // Every shipped code: random LLRs, then noisy codewords
      "shipped": begin
        for (int k = 0; k < bdg_codes_pkg::CODE_COUNT; k++) begin
          codes[k].describe();
          burst(k, 1, (codes[k].lift_m > 4) ? 2 : 5, 12, 0.0, 0);
          burst(k, 1, 25, 12, (k < 3) ? 2.0 : (k < 6) ? 4.0 : 6.0, 1);
        end
      end

      // A clean codeword stops after one iteration; parity holding with a flip runs on
      "early_term": begin
        int index;
        index = bdg_codes_pkg::CODE_COUNT;
        wait_idle();
        set_cfg(12, 13);
        start_burst(index);
        noisy_llr(codes[index], 30.0, llr, cw);
        send_cw(index, llr, 12, 13, want);
        sanity_checks++;
        if (want.iterations != 1 || !want.parity_ok)
          sanity_fail($sformatf("model took %0d iterations on a clean codeword", want.iterations));

        // The stimulus from this generator state has an iteration with every check satisfied and
        // one hard decision changed.
        rng.state = 64'h751a_f2db_380c_1fb6;
        rng.have_spare = 0;
        begin
          bit  info  [];
          real sigma;
          real scale;
          int  value;
          int  norm;
          encoder.load_code(codes[index].lift_m, codes[index].rows, codes[index].cols,
                            codes[index].info_cols, codes[index].punct_mask, codes[index].circ_col,
                            codes[index].circ_shift, codes[index].circ_layer_end);
          info = new[codes[index].info_cols * codes[index].lift()];
          foreach (info[i]) info[i] = rng.bit1();
          encoder.encode(info, cw);
          llr   = new[cw.size()];
          sigma = rng.uniform_range(0.5, 1.3);
          scale = rng.uniform_range(1.0, 8.0);
          norm  = rng.range(4, 15);
          foreach (llr[i]) begin
            value  = $rtoi($floor(((cw[i] ? -1.0 : 1.0) + sigma * rng.gauss()) * scale + 0.5));
            llr[i] = (value > 31) ? 31 : (value < -31) ? -31 : value;
          end
          end_burst();
          wait_idle();
          set_cfg(12, norm);
          start_burst(index);
          send_cw(index, llr, 12, norm, want);
          sanity_checks++;
          index = 0;
          foreach (model.iter_parity_fail[j])
          if (model.iter_parity_fail[j] == 0 && model.iter_hard_changes[j] > 0) index++;
          if (index == 0)
            sanity_fail("the stored case no longer has a satisfied iteration with a flip");
          else
            $display(
                "model: %0d iterations with all checks met and a hard decision changed", index
            );
        end
        end_burst();
        wait_idle();
      end

      // Iteration cap, including 0 acting as 1 and the largest cap
      "cap": begin
        burst(bdg_codes_pkg::CODE_COUNT, 1, 0, 12, 0.0, 0);
        burst(bdg_codes_pkg::CODE_COUNT, 1, 1, 12, 0.0, 0);
        burst(bdg_codes_pkg::CODE_COUNT + 2, 1, 7, 15, 0.0, 0);
        burst(bdg_codes_pkg::CODE_COUNT + 1, 1, 63, 12, 0.0, 0);
        burst(6, 1, 25, 0, 0.0, 0);
      end

      // Codewords back to back through all three banks, with output backpressure
      "back_to_back": begin
        scoreboard.out_ready_percent = 40;
        burst(bdg_codes_pkg::CODE_COUNT + 1, 7, 6, 12, 2.0, 1);
        burst(6, 4, 4, 11, 0.0, 0);
        burst(bdg_codes_pkg::CODE_COUNT + 3, 5, 3, 12, 0.0, 0);
      end

      // Random codes, settings, gaps and backpressure
      "random": begin
        for (int k = 0; k < 6; k++) begin
          code = new();
          code.random_code($sformatf("random%0d", k), rng.range(1, 3), rng.range(2, 8), rng.range(
                           2, 8), 8);
          add_code(code);
        end
        scoreboard.in_gap_percent = 30;
        scoreboard.out_ready_percent = 50;
        for (int k = 0; k < 6; k++)
        burst(codes.size() - 6 + k, rng.range(1, 3), rng.range(1, 10), rng.range(0, 15),
              rng.uniform_range(0.0, 4.0), rng.bit1());
      end

      // Long layers followed by runs of short ones, so that results queue behind the long
      // layer's write-back; Z and the stalls move the clock at which each result lands
      "result_overlap": begin
        int degrees[$];
        int first;
        int short_layers;
        longint earlier;
        first = codes.size();
        for (int k = 0; k < 6; k++) begin
          degrees.delete();
          while (degrees.size() < MAX_ROWS_FMT) begin
            degrees.push_back(rng.range(8, 16));
            short_layers = rng.range(2, 5);
            for (int r = 0; r < short_layers && degrees.size() < MAX_ROWS_FMT; r++)
            degrees.push_back(rng.range(2, 3));
          end
          code = new();
          code.rotating($sformatf("rotating%0d", k), k % 3 + 1, 48, degrees, k + 1);
          code.describe();
          add_code(code);
        end

        // Free-running, then with input gaps and output backpressure
        for (int pass = 0; pass < 2; pass++) begin
          if (pass == 1) begin
            scoreboard.in_gap_percent = 30;
            scoreboard.out_ready_percent = 40;
          end
          for (int k = first; k < codes.size(); k++) begin
            earlier = result_overlaps;
            burst(k, 3, rng.range(2, 4), rng.range(0, 15), 0.0, 0);
            $display("%s: result FIFO written and read in one clock %0d times", codes[k].name,
                     result_overlaps - earlier);
          end
        end
        sanity_checks++;
        if (result_overlaps == 0) sanity_fail("result FIFO never written and read in one clock");
      end

      // Columns past the bank. Each such word is taken as the bank's last word, which no other
      // edge of these layers reads, so the decoder must finish with its port inside the bank.
      "past_bank": begin
        int degrees[$];
        int index;
        bdg_cw_t token;
        for (int r = 0; r < 8; r++) degrees.push_back(6);
        code = new();
        code.rotating("past_bank", 16, 48, degrees, 5);

        // Layers 0, 2 and 4 use columns 0 to 29, and their third edge moves to 48, 54 and 60
        for (int r = 0; r < 6; r += 2) code.circ_col[6*r+2] = 48 + 3 * r;
        code.describe();
        add_code(code);
        index = codes.size() - 1;
        for (int k = 0; k < 3; k++) begin
          wait_idle();
          start_burst(index);
          random_llr(code, llr);
          banks.preload(next_bank, code.lift_m, code.cols, llr);
          want = new();
          want.past_bank = 1;
          want.cap = k + 2;
          want.bank = next_bank;
          want.lift_m = code.lift_m;
          want.cols = code.cols;
          want.name = $sformatf("%s cw %0d cap %0d", code.name, cw_count, want.cap);
          token = random_cw();
          token.bank = BANK_ID_W'(next_bank);
          token.cw_index = CW_INDEX_W'(cw_count);
          scoreboard.send(TOK_CW, burst_desc, token, want, want.cap, 12);
          cw_count++;
          next_bank = (next_bank + 1) % BANKS;
          end_burst();
        end
        wait_idle();
      end

      // Reset in mid-decode, then a codeword offered in the first clock after it
      "reset": begin
        wait_idle();
        set_cfg(25, 12);
        start_burst(bdg_codes_pkg::CODE_COUNT + 2);
        random_llr(codes[bdg_codes_pkg::CODE_COUNT+2], llr);
        send_cw(bdg_codes_pkg::CODE_COUNT + 2, llr, 25, 12, want);
        while (banks.owner < 0) @(posedge tb.clk);
        repeat (300) @(posedge tb.clk);
        reset_unit(3);
        fork
          begin
            table_write(code_base[0], circ_word(codes[0], 0));
            table_accept_cycle = tb.cycle;
            table_idle();
          end
        join_none
        start_burst(bdg_codes_pkg::CODE_COUNT);
        random_llr(codes[bdg_codes_pkg::CODE_COUNT], llr);
        send_cw(bdg_codes_pkg::CODE_COUNT, llr, 25, 12, want);
        end_burst();
        scoreboard.present_head();
        wait_idle();
        $display("first token after reset taken %0d clocks after the reset ended",
                 scoreboard.in_accept_cycle - reset_release_cycle);
        sanity_checks++;
        if (table_accept_cycle != reset_release_cycle)
          sanity_fail($sformatf(
                      "code table write offered in the first clock after reset taken %0d clocks late",
                      table_accept_cycle - reset_release_cycle
                      ));
        sanity_checks++;
        if (scoreboard.decoded != 1)
          sanity_fail($sformatf(
                      "%0d codewords decoded, the one after reset only expected", scoreboard.decoded
                      ));
      end

      // Code table read back
      "table": begin
        bdg_circ_t word;
        foreach (codes[k])
        for (int e = 0; e < codes[k].circulants(); e += 7) begin
          table_read(code_base[k] + e, word);
          sanity_checks++;
          if (word !== circ_word(codes[k], e))
            sanity_fail($sformatf(
                        "code table word %0d: expected %h, read %h",
                        code_base[k] + e,
                        circ_word(
                            codes[k], e
                        ),
                        word
                        ));
        end
        burst(bdg_codes_pkg::CODE_COUNT, 1, 3, 12, 0.0, 0);
      end

      // Clocks per iteration of every shipped code, from runs at two caps
      "cycles": begin
        longint time_low;
        longint time_high;
        for (int k = 0; k < bdg_codes_pkg::CODE_COUNT; k++) begin
          burst(k, 1, 2, 12, 0.0, 0);
          time_low = scoreboard.last_decode_cycles;
          burst(k, 1, 4, 12, 0.0, 0);
          time_high = scoreboard.last_decode_cycles;
          $display("clocks per iteration %s: %0d (%0d circulants, m = %0d, %0d edge words)",
                   codes[k].name, (time_high - time_low) / 2, codes[k].circulants(),
                   codes[k].lift_m, codes[k].circulants() * codes[k].lift_m);
        end
      end

      // Frame error rate of one code (+code, +frames, +esn0)
      "fer": begin
        int frame_errors;
        int errors;
        frame_errors = 0;
        for (int f = 0; f < frames; f++) begin
          wait_idle();
          set_cfg(25, 12);
          start_burst(fer_code);
          noisy_llr(codes[fer_code], esn0_db, llr, cw);
          send_cw(fer_code, llr, 25, 12, want);
          end_burst();
          wait_idle();
          model.decode(llr, 25, 12, hard, iterations, parity);
          errors = 0;
          for (int i = 0; i < codes[fer_code].info_cols * codes[fer_code].lift(); i++)
          errors += (hard[i] != cw[i]);
          frame_errors += (errors > 0);
        end
        $display("frame error rate %s at Es/N0 %0.2f dB: %0d of %0d", codes[fer_code].name,
                 esn0_db, frame_errors, frames);
      end

      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_idle();
    if (scoreboard.decoded == 0) sanity_fail("no codeword was decoded");
    if (banks.errors + scoreboard.errors + sanity_errors == 0)
      $display("TEST PASSED checks=%0d", banks.checks + scoreboard.checks + sanity_checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
