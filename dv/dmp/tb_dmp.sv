// Demapper unit testbench
module tb_dmp;
  import bdg_pkg::*;
  import dmp_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // The testbench drives 1 after the rising edge and samples handshakes 2
  // after it, so no process races the design's flops
  task automatic drive_tick();
    @(posedge clk);
    #1;
  endtask

  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) in_link ();
  bdg_link_if #(.DATA_W(LLR_W)) out_link ();
  bdg_hdr_if hdr ();
  bdg_done_if done ();
  bdg_mem_if #(
      .ADDR_W(MODCOD_ADDR_W),
      .DATA_W($bits(bdg_modcod_t))
  ) modcod_rd ();
  bdg_cfg_if cfg ();

  bdg_dmp dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_link  (in_link),
      .out_link (out_link),
      .hdr      (hdr),
      .done     (done),
      .modcod_rd(modcod_rd),
      .cfg      (cfg)
  );

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------

  string test_name;
  int checks = 0;
  int errors = 0;
  int valid_pct = 80;
  int ready_pct = 80;
  bdg_modcod_t table_mem[2][64];
  burst_c expect_q[$];
  int cycle = 0;
  int watchdog = WATCHDOG_CYCLES;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // Table port: random request stall, response 1 to 3 clocks later
  int rsp_delay = -1;
  logic [MODCOD_ADDR_W-1:0] rsp_addr;
  always begin
    @(posedge clk);
    #2;
    if (!rst_n) begin
      modcod_rd.req_ready = 1'b0;
      modcod_rd.rsp_valid = 1'b0;
      rsp_delay = -1;
    end else begin
      modcod_rd.rsp_valid = 1'b0;
      if (rsp_delay == 0) begin
        modcod_rd.rsp_valid = 1'b1;
        modcod_rd.rsp_rdata = table_mem[rsp_addr[6]][rsp_addr[5:0]];
      end
      if (rsp_delay >= 0) rsp_delay--;
      modcod_rd.req_ready = ($urandom_range(0, 99) < 70);
      if (modcod_rd.req_valid && modcod_rd.req_ready) begin
        rsp_addr  = modcod_rd.req_addr;
        rsp_delay = $urandom_range(0, 2);
      end
    end
  end

  // Sinks
  always begin
    drive_tick();
    out_link.ready = ($urandom_range(0, 99) < ready_pct);
    out_link.desc_ready = ($urandom_range(0, 99) < ready_pct);
    hdr.ready = ($urandom_range(0, 99) < 60);
    done.ready = ($urandom_range(0, 99) < 60);
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  task automatic drive_burst(burst_c b);
    bdg_desc_t d;
    bdg_symbol_t s;
    int count;
    d = '0;
    d.kind = DESC_START;
    d.burst_id = 8'(b.burst_id);
    d.page = b.page;
    d.skip = b.skip;
    d.prof.acq.preamble_len = 14'(b.preamble_len);
    d.prof.dmp.m2m4_log2 = 4'(b.m2m4_log2);
    d.prof.dmp.llr_scale = 8'(b.llr_scale);
    d.prof.carrier.mode = b.pm ? CARRIER_PM : CARRIER_PSK;
    d.prof.carrier.sc_cycles = 5'(b.sc_cycles);
    d.res.tim_rate = 32'sd1234;
    in_link.desc = d;
    in_link.desc_valid = 1'b1;
    #1;
    while (!in_link.desc_ready) begin
      drive_tick();
      #1;
    end
    drive_tick();
    in_link.desc_valid = 1'b0;
    if (!b.skip) begin
      count = (b.keep_symbols < 0) ? b.sym_i.size() : b.keep_symbols;
      for (int k = 0; k < count; k++) begin
        while ($urandom_range(0, 99) >= valid_pct) drive_tick();
        s.i = 16'(b.sym_i[k]);
        s.q = 16'(b.sym_q[k]);
        in_link.data = s;
        in_link.burst_id = 8'(b.burst_id);
        in_link.valid = 1'b1;
        #1;
        while (!in_link.ready) begin
          drive_tick();
          #1;
        end
        drive_tick();
        in_link.valid = 1'b0;
      end
    end
    d.kind = DESC_END;
    d.res.tim_rate = 32'sd1234;
    in_link.desc = d;
    in_link.desc_valid = 1'b1;
    #1;
    while (!in_link.desc_ready) begin
      drive_tick();
      #1;
    end
    drive_tick();
    in_link.desc_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Monitor and scoreboard
  // ---------------------------------------------------------------------------

  typedef enum {
    MON_START,
    MON_DATA
  } mon_state_e;
  mon_state_e mon_state = MON_START;
  burst_c cur;
  int llr_index;
  int done_count = 0;
  int hdr_count = 0;

  task automatic check_int(string what, int expected, int seen, int tolerance = 0);
    checks++;
    if (seen > expected + tolerance || seen < expected - tolerance) begin
      fail($sformatf(
           "%s burst %0d: expected %0d seen %0d",
           what,
           cur == null ? -1 : cur.burst_id,
           expected,
           seen
           ));
    end
  endtask

  always begin
    @(posedge clk);
    #2;
    if (rst_n) begin
      if (hdr.valid && hdr.ready) begin
        hdr_count++;
        if (expect_q.size() == 0) fail("header result with no burst");
        else begin
          cur = expect_q[0];
          checks++;
          if (!cur.exp_hdr_sent)
            fail($sformatf("header result not expected, burst %0d", cur.burst_id));
          check_int("hdr burst id", cur.burst_id, hdr.burst_id);
          check_int("hdr abort", cur.exp_abort, hdr.abort_burst);
          if (cur.exp_abort) check_int("hdr codewords of an abort", 0, hdr.codewords);
          if (!cur.exp_abort) begin
            check_int("hdr qpsk", cur.entry.qpsk, hdr.qpsk);
            check_int("hdr codewords", cur.entry.codewords, hdr.codewords);
            check_int("hdr payload symbols", cur.exp_payload_symbols, hdr.payload_symbols);
          end
        end
      end
      if (done.valid && done.ready) begin
        done_count++;
        if (expect_q.size() > 0) check_int("done burst id", expect_q[0].burst_id, done.burst_id);
      end
      if (out_link.valid && out_link.ready) begin
        if (mon_state != MON_DATA) fail("LLR outside a burst");
        else begin
          if (llr_index >= cur.exp_llr.size()) fail($sformatf("extra LLR burst %0d", cur.burst_id));
          else
            check_int($sformatf("LLR %0d", llr_index), cur.exp_llr[llr_index], int'($signed(
                      out_link.data)), 1);
          llr_index++;
        end
      end
      if (out_link.desc_valid && out_link.desc_ready) begin
        if (expect_q.size() == 0) fail("descriptor with no burst");
        else if (out_link.desc.kind == DESC_START) begin
          cur = expect_q[0];
          if (mon_state != MON_START) fail("START inside a burst");
          check_int("START burst id", cur.burst_id, out_link.desc.burst_id);
          if (!cur.skip) begin
            check_int("modcod index", cur.exp_index, out_link.desc.modcod_index);
            check_int("START skip", cur.exp_abort || cur.entry.codewords == 0, out_link.desc.skip);
            checks++;
            if (!cur.exp_abort && out_link.desc.modcod != cur.entry) fail("modcod entry differs");
          end else begin
            check_int("START skip passthrough", 1, out_link.desc.skip);
          end
          llr_index = 0;
          mon_state = MON_DATA;
        end else begin
          cur = expect_q.pop_front();
          if (mon_state != MON_DATA) fail("END without START");
          check_int("LLR count", cur.skip ? 0 : cur.exp_llr.size(), llr_index);
          check_int("END tim_rate kept", 1234, out_link.desc.res.tim_rate);
          if (!cur.skip) begin
            check_int("hdr margin", cur.exp_margin, out_link.desc.res.hdr_margin);
            cur.seen_snr_pre = int'(out_link.desc.res.snr_pre);
            check_int("snr_pre", cur.exp_snr_pre, out_link.desc.res.snr_pre,
                      2 + cur.exp_snr_pre / 100);
            check_int("snr_pay", cur.exp_snr_pay, out_link.desc.res.snr_pay,
                      2 + cur.exp_snr_pay / 100);
            check_int("empty flag", cur.exp_abort && !cur.exp_pm_qpsk,
                      out_link.desc.flags.empty_entry);
            check_int("QPSK in PM flag", cur.exp_pm_qpsk, out_link.desc.flags.pm_qpsk);
            check_int("END carrier mode kept", cur.pm, out_link.desc.prof.carrier.mode);
            check_int("truncated flag", cur.exp_truncated, out_link.desc.flags.truncated);
            check_int("burst done count", 1, done_count);
            check_int("header result count", cur.exp_hdr_sent, hdr_count);
          end else begin
            check_int("QPSK in PM flag (skip)", 0, out_link.desc.flags.pm_qpsk);
            check_int("burst done count (skip)", 0, done_count);
          end
          done_count = 0;
          hdr_count  = 0;
          mon_state  = MON_START;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  int next_id = 0;
  bdg_cfg_t cfg_value;

  function automatic bdg_modcod_t random_entry(bit valid);
    bdg_modcod_t e = '0;
    int used;
    e.valid = valid;
    e.qpsk = 1'($urandom_range(0, 1));
    e.codewords = 6'($urandom_range(1, 3));
    e.lift_m = 5'($urandom_range(1, 2));
    e.cols = 6'($urandom_range(2, 3));
    e.rows = 5'd1;
    e.info_cols = 6'd1;
    used = $urandom_range(0, 1);
    if (used != 0) e.punct_mask[e.cols-1] = 1'b1;
    e.code_base = 11'($urandom_range(0, 2047));
    e.code_len  = 12'($urandom_range(1, 4095));
    return e;
  endfunction

  function automatic burst_c new_burst(int index, real esn0_db);
    burst_c b = new();
    b.burst_id = next_id % 256;
    next_id++;
    b.preamble_len = ($urandom_range(0, 1) != 0) ? 256 : 301;
    b.index = index;
    b.page = 1'($urandom_range(0, 1));
    b.skip = 1'b0;
    b.m2m4_log2 = $urandom_range(5, 8);
    b.llr_scale = $urandom_range(4, 24);
    b.esn0_db = esn0_db;
    b.keep_symbols = -1;
    b.header_forced = 1'b0;
    b.pm = 1'b0;
    b.sc_cycles = 0;
    b.phase = 0.0;
    return b;
  endfunction

  burst_c drive_q[$];
  bit scenario_done = 1'b0;

  function automatic void prepare(burst_c b);
    b.entry = table_mem[b.page][b.index];
    generate_burst(b, cfg_value, b.entry);
    model_burst(b, cfg_value, b.entry);
    // A forced or cut header can name another entry: rebuild the burst for it
    if (b.exp_index != b.index) begin
      b.index = b.exp_index;
      b.entry = table_mem[b.page][b.index];
      generate_burst(b, cfg_value, b.entry);
      model_burst(b, cfg_value, b.entry);
    end
  endfunction

  function automatic void run_burst(burst_c b);
    prepare(b);
    drive_q.push_back(b);
  endfunction

  // One driver process, so the simulator builds the driving code once
  initial begin
    burst_c b;
    @(posedge rst_n);
    #1;
    forever begin
      while (drive_q.size() == 0) drive_tick();
      b = drive_q.pop_front();
      if (b.reset_at >= 0) begin
        fork
          drive_burst(b);
          repeat (b.reset_at) drive_tick();
        join_any
        disable fork;
        rst_n = 1'b0;
        in_link.valid = 1'b0;
        in_link.desc_valid = 1'b0;
        repeat (3) drive_tick();
        expect_q.delete();
        mon_state = MON_START;
        done_count = 0;
        hdr_count = 0;
        // The next burst's START is presented in the first cycle after reset
        rst_n = 1'b1;
      end else begin
        expect_q.push_back(b);
        drive_burst(b);
      end
    end
  end

  task automatic wait_idle();
    int guard = 0;
    while ((drive_q.size() != 0 || expect_q.size() != 0) && guard < watchdog) begin
      @(posedge clk);
      guard++;
    end
    if (expect_q.size() != 0) fail("bursts still outstanding at the end");
  endtask

  initial begin
    burst_c b;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    cfg_value = '0;
    cfg_value.pre_poly = 24'h00B400;
    cfg_value.pre_seed = 24'h00ACE1;
    cfg_value.unique_word = 64'h1ACF_FC1D_5A3C_96E1;
    cfg.cfg = cfg_value;
    for (int p = 0; p < 2; p++) for (int i = 0; i < 64; i++) table_mem[p][i] = random_entry(1'b1);
    in_link.valid = 1'b0;
    in_link.desc_valid = 1'b0;
    in_link.data = '0;
    in_link.burst_id = '0;
    in_link.desc = '0;
    rst_n = 1'b0;
    repeat (5) drive_tick();
    rst_n = 1'b1;
    drive_tick();

    case (test_name)
      "header_all": begin
        // Every index once, at a low Es/N0
        for (int i = 0; i < 64; i++) begin
          b = new_burst(i, 0.0);
          table_mem[b.page][i].codewords = 6'd1;
          table_mem[b.page][i].lift_m = 5'd1;
          table_mem[b.page][i].cols = 6'd2;
          run_burst(b);
        end
      end
      "tie": begin
        // Two Walsh rows of equal weight, and an all-zero header
        for (int t = 0; t < 12; t++) begin
          automatic int a1 = $urandom_range(0, 31);
          automatic int a2 = (a1 + $urandom_range(1, 31)) % 32;
          automatic int s1 = ($urandom_range(0, 1) != 0) ? -1 : 1;
          automatic int s2 = ($urandom_range(0, 1) != 0) ? -1 : 1;
          b = new_burst(0, 20.0);
          b.header_forced = 1'b1;
          for (int k = 0; k < 128; k++) begin
            b.header_i[k] = (t == 11) ? 0 : 1000 *
                (s1 * (parity6(a1 & (k % 32)) ? -1 : 1) + s2 * (parity6(a2 & (k % 32)) ? -1 : 1));
          end
          b.index = 0;
          run_burst(b);
          checks++;
          if (b.exp_index / 2 != ((t == 11) ? 0 : (a1 < a2 ? a1 : a2)))
            fail("model tie rule disagrees with the lowest index");
        end
      end
      "empty": begin
        for (int t = 0; t < 4; t++) begin
          b = new_burst(20 + t, 10.0);
          table_mem[b.page][b.index].valid = 1'b0;
          run_burst(b);
        end
        // A skipped burst between two normal ones
        b = new_burst(5, 10.0);
        b.skip = 1'b1;
        b.entry = table_mem[b.page][b.index];
        drive_q.push_back(b);
        run_burst(new_burst(9, 10.0));
      end
      "pm_qpsk": begin
        // QPSK and BPSK entries in PM bursts, with PSK bursts and an empty
        // entry among them, and a PM QPSK burst cut in its header
        int pm_entries[6] = '{7, 8, 9, 10, 11, 12};
        foreach (pm_entries[t]) begin
          for (int p = 0; p < 2; p++) begin
            table_mem[p][pm_entries[t]].valid = 1'b1;
            table_mem[p][pm_entries[t]].qpsk  = 1'(t % 2);
          end
        end
        for (int t = 0; t < 6; t++) begin
          b = new_burst(pm_entries[t], 10.0);
          b.pm = 1'b1;
          b.sc_cycles = 1 + 3 * t;
          run_burst(b);
          run_burst(new_burst(pm_entries[t], 10.0));
        end
        b = new_burst(13, 10.0);
        table_mem[b.page][13].valid = 1'b0;
        b.pm = 1'b1;
        b.sc_cycles = 8;
        run_burst(b);
        b = new_burst(8, 20.0);
        b.pm = 1'b1;
        b.sc_cycles = 2;
        b.keep_symbols = b.preamble_len + 100;
        run_burst(b);
        b = new_burst(11, 10.0);
        b.pm = 1'b1;
        b.sc_cycles = 16;
        b.skip = 1'b1;
        b.entry = table_mem[b.page][b.index];
        drive_q.push_back(b);
        b = new_burst(7, 10.0);
        b.pm = 1'b1;
        b.sc_cycles = 1;
        run_burst(b);
      end
      "truncated": begin
        // END in the payload, in the header and in the preamble
        b = new_burst(17, 12.0);
        b.keep_symbols = b.preamble_len + 128 + 64 + 20;
        run_burst(b);
        b = new_burst(33, 12.0);
        b.keep_symbols = b.preamble_len + 70;
        run_burst(b);
        b = new_burst(40, 12.0);
        b.keep_symbols = 100;
        run_burst(b);
        b = new_burst(41, 12.0);
        b.keep_symbols = b.preamble_len + 128;
        run_burst(b);
        run_burst(new_burst(2, 12.0));

        // Three codewords cut right after codeword 0, inside the unique word of
        // codeword 1, one symbol into its payload, and one symbol before the end
        for (int t = 0; t < 4; t++) begin
          int pay;
          b = new_burst(44 + t, 12.0);
          table_mem[b.page][b.index].valid = 1'b1;
          table_mem[b.page][b.index].qpsk = 1'(t % 2);
          table_mem[b.page][b.index].codewords = 6'd3;
          pay = entry_ntx(table_mem[b.page][b.index]) / (t % 2 + 1);
          case (t)
            0: b.keep_symbols = b.preamble_len + HEADER_SYMBOLS + UW_SYMBOLS + pay;
            1: b.keep_symbols = b.preamble_len + HEADER_SYMBOLS + 2 * UW_SYMBOLS + pay - 10;
            2: b.keep_symbols = b.preamble_len + HEADER_SYMBOLS + 2 * (UW_SYMBOLS + pay) - pay + 1;
            default: b.keep_symbols = b.preamble_len + HEADER_SYMBOLS + 3 * (UW_SYMBOLS + pay) - 1;
          endcase
          run_burst(b);
          begin
            int ntx;
            int want;
            ntx  = entry_ntx(table_mem[b.page][b.index]);
            want = (t < 2) ? ntx : (t == 2) ? ntx + (t % 2 + 1) : 3 * ntx - (t % 2 + 1);
            checks++;
            if (b.exp_llr.size() != want || !b.exp_truncated)
              fail($sformatf(
                   "cut %0d: model sends %0d LLRs, truncated %0d, expected %0d and 1",
                   t,
                   b.exp_llr.size(),
                   b.exp_truncated,
                   want
                   ));
          end
        end
        // A burst that ends exactly on its last symbol is whole
        b = new_burst(48, 12.0);
        table_mem[b.page][b.index].valid = 1'b1;
        table_mem[b.page][b.index].codewords = 6'd2;
        b.keep_symbols = b.total_symbols(entry_ntx(table_mem[b.page][b.index]),
                                         table_mem[b.page][b.index].qpsk, 2);
        run_burst(b);
        checks++;
        if (b.exp_truncated) fail("model flags a burst that ended on its last symbol");
      end
      "pm_snr": begin
        // PM preamble estimates against carrier phase errors that stay for the
        // whole burst, from the lowest SNR to the Q8.8 limit. The model's
        // estimate must also be within 1.3 dB of the Es/N0 that was set (4.5
        // sigma at N = 256 and 10 dB). The in-phase form would miss it by about
        // 20 dB at 16 dB and 1 rad, because it counts the quadrature part of the
        // signal as noise.
        real points[8][2] = '{
            '{10.0, 0.0},
            '{10.0, 0.6},
            '{10.0, -0.6},
            '{3.0, 0.6},
            '{16.0, 1.0},
            '{20.0, -0.4},
            '{23.0, 0.3},
            '{-28.0, 0.5}
        };
        foreach (points[t]) begin
          b = new_burst(3 + t, points[t][0]);
          table_mem[b.page][b.index].valid = 1'b1;
          table_mem[b.page][b.index].qpsk = 1'b0;
          b.preamble_len = 512;
          b.pm = 1'b1;
          b.sc_cycles = 8;
          b.phase = points[t][1];
          // Far below any usable SNR the header would name a random entry, so
          // it is sent clean
          if (points[t][0] < 0.0) begin
            b.header_forced = 1'b1;
            for (int k = 0; k < HEADER_SYMBOLS; k++)
            b.header_i[k] = rm_bit(b.index, k % 32) ? -AMPLITUDE : AMPLITUDE;
          end
          run_burst(b);
          $display("PM burst %0d: Es/N0 %0.1f dB, phase %0.1f rad, expected snr_pre %0d",
                   b.burst_id, points[t][0], points[t][1], b.exp_snr_pre);
          if (points[t][0] > 0.0 && b.exp_index == b.index) begin
            real seen_db;
            checks++;
            seen_db = 10.0 * $log10((b.exp_snr_pre + 0.5) / 256.0);
            if (seen_db > points[t][0] + 1.3 || seen_db < points[t][0] - 1.3)
              fail($sformatf(
                   "model PM estimate %0.2f dB at %0.1f dB and %0.1f rad",
                   seen_db,
                   points[t][0],
                   points[t][1]
                   ));
          end
        end
      end
      "pm_snr_bias": begin
        // Bias of the block's PM preamble estimate against the Es/N0 realized
        // in its window, over 24 bursts at 1.48 dB with steady phase errors
        // up to 0.6 rad. One burst's estimate scatters by about 0.35 dB at
        // N = 256, so the mean must stay within 0.3 dB (4 sigma of the mean).
        // The in-phase form's value on the same symbols is shown beside it.
        burst_c runs[$];
        int draw;
        real bias;
        real bias_sq;
        real inphase;
        for (int t = 0; t < 24; t++) begin
          b = new_burst(3, 1.48);
          table_mem[b.page][b.index].valid = 1'b1;
          table_mem[b.page][b.index].qpsk = 1'b0;
          table_mem[b.page][b.index].codewords = 6'd1;
          b.preamble_len = 512;
          b.pm = 1'b1;
          b.sc_cycles = 8;
          draw = $urandom_range(0, 1200);
          b.phase = (draw - 600) / 1000.0;
          // The header is sent clean so every burst keeps its entry
          b.header_forced = 1'b1;
          for (int k = 0; k < HEADER_SYMBOLS; k++)
          b.header_i[k] = rm_bit(b.index, k % 32) ? -AMPLITUDE : AMPLITUDE;
          run_burst(b);
          runs.push_back(b);
        end
        wait_idle();
        bias = 0.0;
        bias_sq = 0.0;
        inphase = 0.0;
        foreach (runs[t]) begin
          real realized_db;
          real seen_db;
          real s1;
          real s2;
          int nda;
          logic [23:0] lfsr;
          nda = runs[t].preamble_len / 2;
          realized_db = 10.0 * $log10(1.0 * AMPLITUDE * AMPLITUDE / (runs[t].window_noise / nda));
          seen_db = 10.0 * $log10((runs[t].seen_snr_pre + 0.5) / 256.0);
          bias += (seen_db - realized_db) / runs.size();
          bias_sq += (seen_db - realized_db) * (seen_db - realized_db) / runs.size();
          lfsr = cfg_value.pre_seed;
          s1   = 0.0;
          s2   = 0.0;
          for (int k = 0; k < runs[t].preamble_len; k++) begin
            if (k >= runs[t].preamble_len / 2) begin
              s1 += (lfsr[0] ? -1.0 : 1.0) * runs[t].sym_i[k];
              s2 += 1.0 * runs[t].sym_i[k] * runs[t].sym_i[k] + 1.0 * runs[t].sym_q[k] * runs[t].sym_q[k];
            end
            lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
          end
          inphase += (10.0 * $log10(s1 * s1 / (nda * s2 - s1 * s1)) - realized_db) / runs.size();
        end
        $display(
            "PM preamble estimate over %0d bursts: bias %0.2f dB, spread %0.2f dB rms, in-phase form %0.2f dB",
            runs.size(), bias, $sqrt(bias_sq - bias * bias), inphase);
        checks++;
        if (bias > 0.3 || bias < -0.3) fail($sformatf("PM estimate bias %0.2f dB", bias));
      end
      "many": begin
        // Codeword counts past four bits: 40 in BPSK, 63 in QPSK, and 63 with
        // END in the payload of codeword 50
        int counts[3] = '{40, 63, 63};
        foreach (counts[t]) begin
          b = new_burst(50 + t, 8.0);
          table_mem[b.page][b.index].valid = 1'b1;
          table_mem[b.page][b.index].qpsk = (t == 1);
          table_mem[b.page][b.index].codewords = 6'(counts[t]);
          table_mem[b.page][b.index].lift_m = 5'd1;
          table_mem[b.page][b.index].cols = 6'd2;
          table_mem[b.page][b.index].punct_mask = '0;
          if (t == 2) b.keep_symbols = b.preamble_len + HEADER_SYMBOLS + 50 * (64 + 128) + 64 + 30;
          run_burst(b);
        end
      end
      "many_fill": begin
        // The largest burst, 63 codewords of 48 x 64 x 16 transmitted bits,
        // ended in the payload of codeword 0, so only its first 20 LLRs go out
        valid_pct = 100;
        ready_pct = 100;
        b = new_burst(60, 8.0);
        table_mem[b.page][b.index].valid = 1'b1;
        table_mem[b.page][b.index].qpsk = 1'b0;
        table_mem[b.page][b.index].codewords = 6'd63;
        table_mem[b.page][b.index].lift_m = 5'd16;
        table_mem[b.page][b.index].cols = 6'd48;
        table_mem[b.page][b.index].punct_mask = '0;
        b.keep_symbols = b.preamble_len + HEADER_SYMBOLS + 64 + 20;
        run_burst(b);
        checks++;
        if (b.exp_llr.size() != 20) fail("model LLR count of the largest burst");
      end
      "reset": begin
        // Reset in mid-burst, then a START in the first cycle after it
        b = new_burst(12, 10.0);
        prepare(b);
        b.reset_at = b.preamble_len + 200;
        drive_q.push_back(b);
        run_burst(new_burst(13, 10.0));
        run_burst(new_burst(14, 10.0));
      end
      default: begin
        // Random bursts with backpressure and gaps
        for (int t = 0; t < 24; t++) begin
          valid_pct = $urandom_range(30, 100);
          ready_pct = $urandom_range(30, 100);
          b = new_burst($urandom_range(0, 63), $urandom_range(4, 14));
          run_burst(b);
        end
      end
    endcase

    wait_idle();
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
