// Output unit testbench: token source with bank contents, record sink and
// a model of the frame and status records
`include "bdg_tb_util.svh"

typedef struct {
  bdg_pkg::bdg_ring_e ring;
  byte unsigned bytes[];
  bit crc_fail;
  bit parity_fail;
  bit page;
} out_record_t;

// Combiner report of a burst's window
typedef struct {
  bit [7:0] burst_id;
  bdg_pkg::bdg_cmb_rec_t rec;
} out_report_t;

typedef struct {
  bdg_pkg::bdg_tok_kind_e kind;
  bdg_pkg::bdg_desc_t desc;
  bdg_pkg::bdg_cw_t cw;
  int words;
  bit crc_bad;
  bit window;
  out_report_t report;
} out_token_t;

// Records as the specification lays them out
class out_model;
  bdg_rng rng;
  int unsigned frame_seq;
  int unsigned status_seq;
  bit [31:0] poly;
  bit [31:0] seed;
  bdg_pkg::bdg_desc_t start;
  int frames;
  int crc_ok;
  int parity_ok;
  out_record_t expected[$];

  function new(bdg_rng rng);
    this.rng = rng;
  endfunction

  function void reset();
    frame_seq  = 0;
    status_seq = 0;
    expected.delete();
  endfunction

  static function void put32(ref byte unsigned bytes[], input int offset, input bit [31:0] value);
    for (int i = 0; i < 4; i++) bytes[offset+i] = value[8*i+:8];
  endfunction

  static function bit [31:0] word0(bdg_pkg::bdg_desc_t desc, bit [7:0] kind);
    return {
      kind, 2'b0, desc.modcod_index, 1'b0, desc.page, desc.profile, desc.entry, desc.burst_id
    };
  endfunction

  function void take_start(bdg_pkg::bdg_desc_t desc, bit [31:0] poly_now, bit [31:0] seed_now);
    start = desc;
    poly = poly_now;
    seed = seed_now;
    frames = 0;
    crc_ok = 0;
    parity_ok = 0;
  endfunction

  // Bank words of a codeword and its expected frame record
  function void codeword(bdg_pkg::bdg_cw_t cw, int words, bit crc_bad,
                         ref bit [639:0] bank_words[]);
    bit info[];
    bit derand[];
    byte unsigned payload[];
    byte unsigned block[];
    bit [31:0] crc;
    bit [31:0] received;
    out_record_t record;
    int length;
    int k;
    k = 64 * words;
    info = new[k];
    payload = new[k / 8 - 4];
    foreach (payload[n]) payload[n] = byte'(rng.next());
    crc = bdg_crc32::of_bytes(payload);
    received = crc_bad ? crc ^ (32'h1 << rng.range(0, 31)) : crc;
    block = new[k / 8];
    foreach (payload[n]) block[n] = payload[n];
    for (int i = 0; i < 4; i++) block[k/8-4+i] = received[8*i+:8];
    foreach (info[n]) info[n] = block[n/8][n%8];
    bdg_lfsr::bits(poly, seed, k, derand);

    // Posteriors: negative for a 1, any magnitude
    bank_words = new[words];
    for (int w = 0; w < words; w++) begin
      for (int lane = 0; lane < 64; lane++) begin
        bit value;
        bit [9:0] posterior;
        value = info[64*w+lane] ^ derand[64*w+lane];
        posterior = value ? 10'(-rng.range(1, 512)) : 10'(rng.range(0, 511));
        bank_words[w][10*lane+:10] = posterior;
      end
    end

    length = 32 + 16 * ((k / 8 + 15) / 16);
    record.ring = bdg_pkg::RING_FRAME;
    record.bytes = new[length];
    foreach (record.bytes[n]) record.bytes[n] = 0;
    put32(record.bytes, 0, word0(start, 8'hF5));
    put32(record.bytes, 4, {
          10'b0,
          6'(cw.iterations),
          start.flags.overrun,
          cw.truncated,
          cw.parity_ok,
          !crc_bad,
          6'(start.modcod.codewords),
          6'(cw.cw_index)
          });
    put32(record.bytes, 8, {16'(length), 16'(k / 8 - 4)});
    put32(record.bytes, 12, frame_seq);
    put32(record.bytes, 16, received);
    put32(record.bytes, 20, crc);
    put32(record.bytes, 24, start.acq.arrival_time[31:0]);
    put32(record.bytes, 28, start.acq.arrival_time[63:32]);
    foreach (block[n]) record.bytes[32+n] = block[n];
    record.crc_fail = crc_bad;
    record.parity_fail = !cw.parity_ok;
    expected.push_back(record);
    frame_seq++;
    frames++;
    crc_ok += !crc_bad;
    parity_ok += cw.parity_ok;
  endfunction

  // A window opened with the combiner enabled adds words 0x40 to 0x4C
  function void status(bdg_pkg::bdg_desc_t desc, bit window, bdg_pkg::bdg_cmb_rec_t report);
    out_record_t record;
    bit words;
    words = window && report.enabled;
    record.ring = bdg_pkg::RING_STATUS;
    record.bytes = new[words ? 80 : 64];
    record.page = desc.page;
    put32(record.bytes, 0, word0(desc, 8'h5A));
    put32(record.bytes, 4, {
          1'b0,
          words,
          desc.prof.carrier.mode == bdg_pkg::CARRIER_PM,
          desc.flags.pm_qpsk,
          6'(parity_ok),
          6'(crc_ok),
          6'(frames),
          desc.res.locked,
          desc.acq.detect,
          desc.flags.slip,
          desc.flags.truncated,
          desc.flags.empty_entry,
          desc.flags.no_detect,
          desc.flags.overrun,
          desc.flags.win_cut,
          desc.flags.config_err,
          desc.flags.missed
          });
    put32(record.bytes, 8, {desc.res.hdr_margin, 16'(status_seq)});
    put32(record.bytes, 12, desc.res.overrun_count);
    put32(record.bytes, 16, desc.win_time[31:0]);
    put32(record.bytes, 20, desc.win_time[63:32]);
    put32(record.bytes, 24, 32'(desc.acq.arrival_time - desc.win_time));
    put32(record.bytes, 28, desc.acq.peak);
    put32(record.bytes, 32, desc.acq.noise);
    put32(record.bytes, 36, {desc.res.slips, 3'b0, 11'(desc.acq.peak_hyp), 10'(desc.acq.peak_bin)});
    put32(record.bytes, 40, {desc.acq.index_frac, 7'b0, desc.acq.index});
    put32(record.bytes, 44, desc.acq.freq);
    put32(record.bytes, 48, {desc.acq.amplitude, desc.acq.phase});
    put32(record.bytes, 52, {desc.res.snr_pay, desc.res.snr_pre});
    put32(record.bytes, 56, desc.res.pll_freq);
    put32(record.bytes, 60, desc.res.tim_rate);
    if (words) begin
      put32(record.bytes, 64, {
            25'b0,
            report.aligned,
            report.delay_err,
            report.align_err,
            report.fallback,
            report.locked,
            2'(report.source)
            });
      put32(record.bytes, 68, report.tau);
      put32(record.bytes, 72, report.theta);
      put32(record.bytes, 76, 32'b0);
    end
    expected.push_back(record);
    status_seq++;
  endfunction
endclass

module bdg_out_tb;
  import bdg_pkg::*;

  `include "crc32_vectors.svh"

  localparam longint WATCHDOG = 600000;

  logic clk;
  logic rst_n;

  bdg_tok_if tok ();
  bdg_bank_if bank ();
  bdg_free_if release_bank ();
  bdg_rec_if rec ();
  bdg_cfg_if cfg ();
  bdg_evt_if evt ();
  bdg_cmb_rec_if cmb_rec ();

  bdg_out dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .tok         (tok),
      .bank        (bank),
      .release_bank(release_bank),
      .rec         (rec),
      .cfg         (cfg),
      .evt         (evt),
      .cmb_rec     (cmb_rec)
  );

  bdg_rng rng;
  out_model model;
  string test_name;
  int seed;
  int checks;
  int errors;
  longint cycle;

  // Stimulus settings
  int rec_ready_percent;
  int release_ready_percent;
  int tok_gap_percent;
  int max_cols;
  int max_lift;
  int crc_bad_percent;
  int cmb_enable_percent;
  int report_percent;
  int report_lead;

  // Combiner reports, drawn from their own generator so that the other
  // stimulus does not depend on them
  bdg_rng report_rng;
  out_report_t reports[$];
  int reports_ahead;

  // Token source
  out_token_t tokens[$];
  bit presenting;
  logic [BANK_DATA_W-1:0] bank_mem[BANKS][];
  int next_bank;
  int owned_bank;
  bit owning;

  // Sink
  byte unsigned got[$];
  int got_beats;
  int record_beats;
  bdg_ring_e got_ring;
  int records_seen;
  int frames_seen;
  int status_seen;
  bit expect_frame_evt;
  bit expect_crc_evt;
  bit expect_parity_evt;
  bit expect_status_evt;
  bit expect_page;

  // Reset requests
  int rst_left;
  bit take_expected;
  int bursts_done;

  // Handshakes sampled mid-cycle
  bit tok_fire;
  bit reset_seen;
  bit rec_fire;
  bit release_fire;
  bit read_now;
  logic [BANK_ADDR_W-1:0] read_addr;
  logic [BANK_DATA_W-1:0] read_pipe;
  bit read_pipe_valid;
  bit report_pop_now;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  always @(negedge clk) begin
    tok_fire = tok.valid && tok.ready;
    rec_fire = rec.valid && rec.ready;
    release_fire = release_bank.valid && release_bank.ready;
    read_now = bank.rd_en;
    reset_seen = !rst_n;
    read_addr = bank.rd_addr;
    report_pop_now = dut.report_pop;
  end

  // Random descriptor contents
  function automatic bdg_desc_t random_desc(bdg_desc_kind_e kind, int cols, int lift,
                                            int codewords);
    bdg_desc_t desc;
    desc = '0;
    desc.kind = kind;
    desc.burst_id = 8'(rng.next());
    desc.entry = 4'(rng.next());
    desc.profile = 2'(rng.next());
    desc.page = 1'(rng.next());
    desc.win_time = rng.next();
    desc.flags = 9'(rng.next());
    desc.acq.detect = 1'(rng.next());
    desc.acq.index = 17'(rng.next());
    desc.acq.index_frac = 8'(rng.next());
    desc.acq.freq = 32'(rng.next());
    desc.acq.phase = 16'(rng.next());
    desc.acq.amplitude = 16'(rng.next());
    desc.acq.peak = 32'(rng.next());
    desc.acq.noise = 32'(rng.next());
    desc.acq.peak_bin = 10'(rng.next());
    desc.acq.peak_hyp = 11'(rng.next());
    desc.acq.arrival_time = desc.win_time + 64'(rng.range(0, 1 << 30));
    desc.modcod_index = 6'(rng.next());
    desc.modcod.valid = 1'b1;
    desc.modcod.codewords = 6'(codewords);
    desc.modcod.info_cols = 6'(cols);
    desc.modcod.lift_m = 5'(lift);
    desc.res.overrun_count = 32'(rng.next());
    desc.res.tim_rate = 32'(rng.next());
    desc.res.locked = 1'(rng.next());
    desc.res.slips = 8'(rng.next());
    desc.res.pll_freq = 32'(rng.next());
    desc.res.snr_pre = 16'(rng.next());
    desc.res.snr_pay = 16'(rng.next());
    desc.res.hdr_margin = 16'(rng.next());
    desc.prof.carrier.mode = bdg_carrier_e'(rng.next() & 1);
    desc.prof.carrier.sc_cycles = 5'(rng.next());
    return desc;
  endfunction

  // One burst of tokens: START, C codewords, END
  task automatic add_burst(int codewords, int cols, int lift, bit force_window = 1'b0);
    out_token_t token;
    bdg_desc_t  start;
    start = random_desc(DESC_START, cols, lift, codewords);
    token.kind = TOK_START;
    token.desc = start;
    token.words = cols * lift;
    tokens.push_back(token);
    for (int c = 0; c < codewords; c++) begin
      token.kind = TOK_CW;
      token.cw.bank = 2'(next_bank);
      next_bank = (next_bank + 1) % BANKS;
      token.cw.cw_index = 6'(c);
      token.cw.iterations = 6'(rng.range(1, 50));
      token.cw.parity_ok = (rng.range(0, 99) >= 20);
      token.cw.truncated = (rng.range(0, 99) < 10);
      token.crc_bad = (rng.range(0, 99) < crc_bad_percent);
      tokens.push_back(token);
    end
    token.kind = TOK_END;
    token.desc = random_desc(DESC_END, cols, lift, codewords);
    if (force_window) begin
      token.desc.flags.missed = 1'b0;
      token.desc.flags.config_err = 1'b0;
    end
    token.window = !(token.desc.flags.missed || token.desc.flags.config_err);
    token.report = random_report(token.desc.burst_id);
    tokens.push_back(token);
    if (token.window) reports.push_back(token.report);
  endtask

  function automatic out_report_t random_report(bit [7:0] burst_id);
    out_report_t report;
    report.burst_id = burst_id;
    report.rec.enabled = (report_rng.range(0, 99) < cmb_enable_percent);
    report.rec.source = bdg_cmb_source_e'(report_rng.range(0, 2));
    report.rec.locked = report_rng.bit1();
    report.rec.aligned = report_rng.bit1();
    report.rec.fallback = report_rng.bit1();
    report.rec.align_err = report_rng.bit1();
    report.rec.delay_err = report_rng.bit1();
    report.rec.tau = 32'(report_rng.next());
    report.rec.theta = 32'(report_rng.next());
    return report;
  endfunction

  // After a reset the unit has lost its reports, so the bursts left are
  // reported again from the start
  function automatic void reports_restart();
    reports.delete();
    reports_ahead = 0;
    foreach (tokens[t]) begin
      if (tokens[t].kind == TOK_END && tokens[t].window) reports.push_back(tokens[t].report);
    end
  endfunction

  // Reports come in order, at most report_lead of them waiting in the unit,
  // and at times after their bursts' ENDs, so that the unit has to wait
  function automatic void push_report();
    cmb_rec.valid <= 1'b0;
    if (reports.size() != 0 && reports_ahead < report_lead && report_rng.range(
            0, 99
        ) < report_percent) begin
      out_report_t report;
      report = reports.pop_front();
      cmb_rec.valid <= 1'b1;
      cmb_rec.burst_id <= report.burst_id;
      cmb_rec.rec <= report.rec;
      reports_ahead++;
    end
  endfunction

  // Model runs when a token is presented, so the bank holds its codeword
  // before the unit can read it
  function automatic void prepare(input out_token_t token);
    bit [639:0] words[];
    case (token.kind)
      TOK_START: begin
        cfg.cfg.derand_poly = 32'(rng.next()) | 32'h8000_0000;
        cfg.cfg.derand_seed = 32'(rng.next());
      end
      TOK_CW: begin
        model.codeword(token.cw, model.start.modcod.info_cols * model.start.modcod.lift_m,
                       token.crc_bad, words);
        bank_mem[token.cw.bank] = new[words.size()];
        foreach (words[w]) bank_mem[token.cw.bank][w] = words[w];
      end
      default: ;
    endcase
  endfunction

  function automatic void present(bit now = 1'b0);
    if (tokens.size() == 0 || (!presenting && !now && rng.range(0, 99) < tok_gap_percent)) begin
      tok.valid <= 1'b0;
      return;
    end
    if (!presenting) prepare(tokens[0]);
    presenting = 1'b1;
    tok.valid <= 1'b1;
    tok.kind <= tokens[0].kind;
    tok.desc <= tokens[0].desc;
    tok.cw <= tokens[0].cw;
  endfunction

  function automatic void token_taken();
    out_token_t token;
    token = tokens.pop_front();
    presenting = 1'b0;
    case (token.kind)
      TOK_START: begin
        model.take_start(token.desc, cfg.cfg.derand_poly, cfg.cfg.derand_seed);
        // The unit sampled the settings with the token, so change them now
        cfg.cfg.derand_poly = 32'(rng.next());
        cfg.cfg.derand_seed = 32'(rng.next());
      end
      TOK_CW: begin
        check(!owning, "CW token taken while a bank is still owned");
        owning = 1'b1;
        owned_bank = token.cw.bank;
      end
      default: begin
        model.status(token.desc, token.window, token.report.rec);
        bursts_done++;
      end
    endcase
  endfunction

  // Sink side: compare whole records with the model
  function automatic void record_beat();
    if (rec.first) begin
      check(got.size() == 0, "record starts before the last one ended");
      got.delete();
      got_beats = 0;
      record_beats = rec.beats;
      got_ring = rec.ring;
    end
    check(rec.beats == 10'(record_beats) && rec.ring == got_ring && rec.first == (got_beats == 0),
          "beat flags inside a record");
    for (int i = 0; i < 16; i++) got.push_back(rec.data[8*i+:8]);
    got_beats++;
    check(rec.last == (got_beats == record_beats), $sformatf(
          "last flag at beat %0d of %0d", got_beats, record_beats));
    if (rec.last) begin
      out_record_t want;
      records_seen++;
      if (model.expected.size() == 0) begin
        fail("record with none expected");
      end else begin
        want = model.expected.pop_front();
        check(got_ring == want.ring && got.size() == want.bytes.size(), $sformatf(
              "record %0d ring %0d length %0d, expected ring %0d length %0d",
              records_seen,
              got_ring,
              got.size(),
              want.ring,
              want.bytes.size()
              ));
        if (got.size() == want.bytes.size()) begin
          for (int n = 0; n < got.size(); n++) begin
            checks++;
            if (got[n] != want.bytes[n]) begin
              fail($sformatf(
                   "record %0d ring %0d byte %0d is %02h, expected %02h",
                   records_seen,
                   got_ring,
                   n,
                   got[n],
                   want.bytes[n]
                   ));
              break;
            end
          end
        end
        expect_frame_evt = (want.ring == RING_FRAME);
        expect_crc_evt = (want.ring == RING_FRAME) && want.crc_fail;
        expect_parity_evt = (want.ring == RING_FRAME) && want.parity_fail;
        expect_status_evt = (want.ring == RING_STATUS);
        expect_page = (want.ring == RING_STATUS) && want.page;
      end
      got.delete();
    end
  endfunction

  // Bank with its two-clock read latency
  always @(posedge clk) begin
    read_pipe_valid <= read_now;
    if (read_now && owning && read_addr < bank_mem[owned_bank].size())
      read_pipe <= bank_mem[owned_bank][read_addr];
    else read_pipe <= {BANK_DATA_W{1'bx}};
    bank.rd_data <= read_pipe_valid ? read_pipe : {10{64'(rng.next())}};
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG)
      $fatal(
          1,
          "watchdog: %0d cycles, %0d tokens and %0d records left, bank owned %0d, unit state %0d",
          cycle,
          tokens.size(),
          model.expected.size(),
          owning,
          dut.state
      );
    if (model != null) begin
      if (read_now)
        check(owning && read_addr < bank_mem[owned_bank].size(), "bank read outside the codeword");
      if (take_expected) begin
        take_expected = 1'b0;
        check(tok_fire, "token taken in the first cycle after the reset");
      end
      if (rst_left > 0) begin
        rst_left--;
        rst_n <= 1'b0;
        tok.valid <= 1'b0;
        cmb_rec.valid <= 1'b0;
        presenting = 1'b0;
        owning = 1'b0;
        got.delete();
        model.reset();
        expect_frame_evt = 0;
        expect_crc_evt = 0;
        expect_parity_evt = 0;
        expect_status_evt = 0;
        expect_page = 0;
        // Drop the burst in progress and offer the next START in the first
        // cycle after the reset
        while (tokens.size() != 0 && tokens[0].kind != TOK_START) void'(tokens.pop_front());
        reports_restart();
        if (rst_left == 0) begin
          rst_n <= 1'b1;
          if (tokens.size() != 0) begin
            present(1'b1);
            take_expected = 1'b1;
          end
        end
      end else begin
        // Events one clock after the last beat was taken
        if (!reset_seen && cycle > 2)
          check(
              evt.frame == expect_frame_evt && evt.frame_crc_fail == expect_crc_evt
              && evt.frame_parity_fail == expect_parity_evt && evt.status == expect_status_evt
              && evt.status_page == expect_page,
              "event pulses");
        expect_frame_evt = 0;
        expect_crc_evt = 0;
        expect_parity_evt = 0;
        expect_status_evt = 0;
        expect_page = 0;
        if (tok_fire) token_taken();
        if (release_fire) begin
          check(owning && release_bank.bank == 2'(owned_bank), "released bank is the owned one");
          owning = 1'b0;
        end
        if (rec_fire) record_beat();
        if (report_pop_now) reports_ahead--;
        present();
        push_report();
        rec.ready <= (rng.range(0, 99) < rec_ready_percent);
        release_bank.ready <= (rng.range(0, 99) < release_ready_percent);
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained();
    while (tokens.size() != 0 || model.expected.size() != 0 || owning) @(posedge clk);
    wait_cycles(10);
  endtask

  task automatic random_bursts(int count);
    for (int b = 0; b < count; b++) begin
      add_burst(rng.range(0, 3), rng.range(1, max_cols), rng.range(1, max_lift));
    end
  endtask

  // The testbench CRC against zlib's values
  task automatic check_crc_reference();
    for (int v = 0; v < CRC_VECTOR_COUNT; v++) begin
      byte unsigned data[];
      data = new[crc_vector_hex[v].len() / 2];
      foreach (data[n]) data[n] = byte'(crc_vector_hex[v].substr(2 * n, 2 * n + 1).atohex());
      check(bdg_crc32::of_bytes(data) == crc_vector_value[v], $sformatf(
            "CRC reference, vector %0d", v));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "out_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(longint'(seed) * 104729 + longint'(test_name.len()));
    report_rng = new(longint'(seed) * 7919 + 17);
    model = new(rng);
    rec_ready_percent = 70;
    release_ready_percent = 60;
    tok_gap_percent = 30;
    max_cols = 8;
    max_lift = 4;
    crc_bad_percent = 25;
    cmb_enable_percent = 0;
    report_percent = 100;
    report_lead = 8;
    cfg.cfg = '0;
    tok.valid = 1'b0;
    cmb_rec.valid = 1'b0;
    rec.ready = 1'b0;
    release_bank.ready = 1'b0;
    rst_n = 1'b0;
    check_crc_reference();
    wait_cycles(4);
    rst_n <= 1'b1;

    case (test_name)
      "out_basic": begin
        rec_ready_percent = 100;
        release_ready_percent = 100;
        tok_gap_percent = 0;
        crc_bad_percent = 0;
        for (int b = 0; b < 4; b++) add_burst(2, 2 + b, 2);
        wait_drained();
      end
      "out_random": begin
        random_bursts(40);
        wait_drained();
      end
      "out_sizes": begin
        // Smallest and largest information blocks, odd and even word counts
        add_burst(1, 1, 1);
        add_burst(1, 47, 16);
        add_burst(2, 3, 5);
        add_burst(1, 47, 15);
        add_burst(0, 4, 4);
        wait_drained();
      end
      "out_many": begin
        // Codeword counts past four bits, with the frame counts of the status
        // records running to 63
        add_burst(40, 1, 1);
        add_burst(63, 2, 1);
        add_burst(17, 1, 2);
        max_lift = 1;
        max_cols = 2;
        for (int b = 0; b < 3; b++) add_burst(rng.range(16, 63), rng.range(1, 2), 1);
        wait_drained();
      end
      "out_pm": begin
        // PM and PSK bursts, and PM bursts ended by a QPSK entry with no frames
        out_token_t token;
        for (int b = 0; b < 12; b++) begin
          add_burst((b % 3 == 0) ? 0 : 1 + b % 2, 2, 1);
          token = tokens.pop_back();
          token.desc.flags = '0;
          token.desc.flags.pm_qpsk = (b % 3 == 0) && (b % 2 == 1);
          token.desc.flags.empty_entry = (b % 3 == 0) && (b % 2 == 0);
          token.desc.prof.carrier.mode = bdg_carrier_e'(b % 2);
          token.desc.prof.carrier.sc_cycles = 5'(1 + b);
          token.window = 1'b1;
          tokens.push_back(token);
        end
        // Every burst now has a window, so each gets its report
        reports_restart();
        wait_drained();
      end
      "out_cmb": begin
        // Combiner words in about half of the records, reports that come
        // late, then the queue filled to its bound while the DMA stalls
        cmb_enable_percent = 50;
        report_percent = 5;
        random_bursts(30);
        wait_drained();
        report_percent = 100;
        report_lead = 20;
        rec_ready_percent = 0;
        for (int b = 0; b < 24; b++) add_burst(0, 1, 1, 1'b1);
        for (int wait_left = 2000; wait_left > 0; wait_left--) begin
          if (int'(dut.report_stored) + int'(dut.report_valid) == 20) break;
          @(posedge clk);
        end
        check(int'(dut.report_stored) + int'(dut.report_valid) == 20, $sformatf(
              "%0d reports queued while the records stall, expected 20",
              int'(dut.report_stored) + int'(dut.report_valid)
              ));
        rec_ready_percent = 70;
        wait_drained();
        // Receive resets while a status record waits for its report
        report_percent = 0;
        for (int round = 0; round < 3; round++) begin
          add_burst(1, 2, 1, 1'b1);
          add_burst(0, 1, 1, 1'b1);
          while (!(dut.state == 9 && dut.report_wait)) @(posedge clk);
          wait_cycles(rng.range(0, 5));
          rst_left = RX_RESET_CYCLES;
          while (rst_left != 0) @(posedge clk);
          report_percent = 30;
          wait_drained();
          report_percent = 0;
        end
      end
      "out_reset": begin
        // Receive reset in the check pass, the send pass and the status
        // record, each followed by a token in the first cycle after it
        int target;
        int reset_states[$];
        for (int round = 0; round < 6; round++) begin
          add_burst(2, 8, 4);
          add_burst(1, 2, 2);
          // Unit states 2, 6 and 10 are the check pass, the send pass and
          // the status record
          target = (round % 3 == 0) ? 2 : (round % 3 == 1) ? 6 : 10;
          while (int'(dut.state) != target) @(posedge clk);
          wait_cycles(rng.range(0, 3));
          reset_states.push_back(int'(dut.state));
          rst_left = RX_RESET_CYCLES;
          while (rst_left != 0) @(posedge clk);
          wait_drained();
        end
        random_bursts(5);
        wait_drained();
        $display("unit states at the resets: %p", reset_states);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    check(got.size() == 0 && model.expected.size() == 0, "all records delivered");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED checks=%0d", checks);
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
