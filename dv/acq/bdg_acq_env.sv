// Capture ring model, job driver and result scoreboard of the acquisition testbench
`ifndef BDG_ACQ_ENV_SV
`define BDG_ACQ_ENV_SV

class bdg_acq_ring;

  virtual bdg_acq_if vif;
  virtual bdg_acq_tb_if tb;
  bdg_rng rng;

  // Window as stored, and the writer
  int window_i[];
  int window_q[];
  int stored_len;
  bit writer_pace;
  int written_at_start;
  longint writer_start;
  int gap_percent;
  int req_ready_percent;

  // Expected request sequence
  int preamble_len;
  int passes;
  int next_pass;

  // Stream state
  bit active;
  int req_start;
  int req_count;
  int taken;

  int errors;
  int checks;

  function new(virtual bdg_acq_if vif, virtual bdg_acq_tb_if tb, bdg_rng rng);
    this.vif = vif;
    this.tb = tb;
    this.rng = rng;
    gap_percent = 0;
    req_ready_percent = 100;
    writer_pace = 0;
    active = 0;
  endfunction

  function void load(int window_i[], int window_q[], int stored_len, int preamble_len, int passes);
    this.window_i = window_i;
    this.window_q = window_q;
    this.stored_len = stored_len;
    this.preamble_len = preamble_len;
    this.passes = passes;
    next_pass = 0;
    writer_start = tb.cycle;
  endfunction

  // Samples the writer has stored by now; one every 4.25 clocks at 50 Msym/s
  function int written();
    longint count;
    if (!writer_pace) return stored_len;
    count = written_at_start + ((tb.cycle - writer_start) * 4) / 17;
    return (count > stored_len) ? stored_len : int'(count);
  endfunction

  function void fail(string text);
    errors++;
    $error("acq ring: %s", text);
  endfunction

  task run();
    int index;
    bit available;
    forever begin
      @(posedge tb.clk);
      if (!tb.rst_n) begin
        active = 0;
        vif.req_ready <= 1'b0;
        vif.rd_valid  <= 1'b0;
        vif.rd_last   <= 1'b0;
        vif.rd_sample <= '0;
        continue;
      end

      // Handshakes at this edge
      checks++;
      if (!active && vif.rd_ready) fail("rd_ready high with no request outstanding");
      if (vif.rd_valid && !vif.rd_ready)
        fail($sformatf(
             "rd_ready low in the middle of a stream (sample %0d of %0d)", taken, req_count));
      if (vif.rd_valid && vif.rd_ready) begin
        taken++;
        if (taken == req_count) active = 0;
      end
      if (vif.req_valid && vif.req_ready) begin
        checks++;
        if (active) fail("request while the previous stream is still running");
        if (vif.req_start != 64 * next_pass || vif.req_count != 2 * preamble_len + 64)
          fail($sformatf(
               "pass %0d request: expected start %0d count %0d, seen start %0d count %0d",
               next_pass,
               64 * next_pass,
               2 * preamble_len + 64,
               vif.req_start,
               vif.req_count
               ));
        if (next_pass >= passes) fail($sformatf("request for pass %0d of %0d", next_pass, passes));
        next_pass++;
        active = 1;
        req_start = vif.req_start;
        req_count = vif.req_count;
        taken = 0;
      end

      // Outputs for the next clock
      vif.req_ready <= (rng.range(1, 100) <= req_ready_percent);
      if (active && taken < req_count) begin
        index = req_start + taken;
        available = (index < written()) || (written() >= stored_len);
        if (available && rng.range(1, 100) > gap_percent) begin
          vif.rd_valid <= 1'b1;
          vif.rd_last  <= (taken == req_count - 1);
          if (index < stored_len) begin
            vif.rd_sample.i <= 12'(window_i[index]);
            vif.rd_sample.q <= 12'(window_q[index]);
          end else vif.rd_sample <= '0;
        end else begin
          vif.rd_valid  <= 1'b0;
          vif.rd_last   <= 1'b0;
          vif.rd_sample <= '0;
        end
      end else begin
        vif.rd_valid  <= 1'b0;
        vif.rd_last   <= 1'b0;
        vif.rd_sample <= '0;
      end
    end
  endtask

endclass

class bdg_acq_scoreboard;

  virtual bdg_acq_if vif;
  virtual bdg_acq_tb_if tb;
  virtual bdg_evt_if evt;
  bdg_rng rng;

  bdg_pkg::bdg_desc_t expected[$];
  bdg_pkg::bdg_desc_t seen[$];
  int res_ready_percent;
  int results;
  int errors;
  int checks;
  bit busy;
  longint job_cycle;
  longint result_cycle[$];
  longint last_time;

  // Clocks in which the ring holds the unit back, counted from the job to its first res_valid
  longint ring_wait;
  longint result_wait[$];

  function new(virtual bdg_acq_if vif, virtual bdg_acq_tb_if tb, virtual bdg_evt_if evt,
               bdg_rng rng);
    this.vif = vif;
    this.tb = tb;
    this.evt = evt;
    this.rng = rng;
    res_ready_percent = 100;
    busy = 0;
  endfunction

  function void fail(string text);
    errors++;
    $error("acq result: %s", text);
  endfunction

  function void compare(bdg_pkg::bdg_desc_t seen, bdg_pkg::bdg_desc_t want);
    string text;
    checks++;
    if (seen === want) return;
    text = $sformatf(
        "job burst %0d (P=%0d L=%0d N=2^%0d W=%0d B=%0d):",
        want.burst_id,
        want.prof.acq.preamble_len,
        want.prof.acq.seg_len,
        want.prof.acq.fft_log2,
        want.prof.acq.win_sym,
        want.prof.acq.bin_limit
    );
    if (seen.acq.detect !== want.acq.detect)
      text = {text, $sformatf(" detect exp %0d seen %0d;", want.acq.detect, seen.acq.detect)};
    if (seen.acq.peak_hyp !== want.acq.peak_hyp || seen.acq.peak_bin !== want.acq.peak_bin)
      text = {
        text,
        $sformatf(
            " peak cell exp h%0d b%0d seen h%0d b%0d;",
            want.acq.peak_hyp,
            want.acq.peak_bin,
            seen.acq.peak_hyp,
            seen.acq.peak_bin
        )
      };
    if (seen.acq.peak !== want.acq.peak)
      text = {text, $sformatf(" peak exp %0d seen %0d;", want.acq.peak, seen.acq.peak)};
    if (seen.acq.noise !== want.acq.noise)
      text = {text, $sformatf(" noise exp %0d seen %0d;", want.acq.noise, seen.acq.noise)};
    if (seen.acq.index !== want.acq.index || seen.acq.index_frac !== want.acq.index_frac)
      text = {
        text,
        $sformatf(
            " index exp %0d+%0d/256 seen %0d+%0d/256;",
            want.acq.index,
            want.acq.index_frac,
            seen.acq.index,
            seen.acq.index_frac
        )
      };
    if (seen.acq.freq !== want.acq.freq)
      text = {text, $sformatf(" freq exp %0d seen %0d;", want.acq.freq, seen.acq.freq)};
    if (seen.acq.phase !== want.acq.phase)
      text = {text, $sformatf(" phase exp %0d seen %0d;", want.acq.phase, seen.acq.phase)};
    if (seen.acq.amplitude !== want.acq.amplitude)
      text = {
        text, $sformatf(" amplitude exp %0d seen %0d;", want.acq.amplitude, seen.acq.amplitude)
      };
    if (seen.acq.arrival_time !== want.acq.arrival_time)
      text = {
        text, $sformatf(" arrival exp %0d seen %0d;", want.acq.arrival_time, seen.acq.arrival_time)
      };
    if (seen.flags !== want.flags)
      text = {text, $sformatf(" flags exp %b seen %b;", want.flags, seen.flags)};
    if ({seen.kind, seen.burst_id, seen.entry, seen.profile, seen.page, seen.win_time, seen.skip,
         seen.prof, seen.modcod_index, seen.modcod, seen.res} !==
        {want.kind, want.burst_id, want.entry, want.profile, want.page, want.win_time, want.skip,
         want.prof, want.modcod_index, want.modcod, want.res})
      text = {text, " descriptor fields outside acq changed;"};
    fail(text);
  endfunction

  task run();
    forever begin
      @(posedge tb.clk);
      if (!tb.rst_n) begin
        vif.res_ready <= 1'b0;
        busy = 0;
        continue;
      end
      if (busy && last_time < 0 &&
          ((vif.req_valid && !vif.req_ready) || (vif.rd_ready && !vif.rd_valid)))
        ring_wait++;

      checks++;
      if (evt.detected !== (vif.res_valid && vif.res_ready && vif.res_desc.acq.detect))
        fail($sformatf(
             "evt.detected %0d with res_valid %0d res_ready %0d detect %0d",
             evt.detected,
             vif.res_valid,
             vif.res_ready,
             vif.res_desc.acq.detect
             ));
      if (vif.job_valid && vif.job_ready) begin
        if (busy) fail("job taken while the previous one has no result yet");
        busy = 1;
        job_cycle = tb.cycle;
        last_time = -1;
        ring_wait = 0;
      end else if (busy && vif.job_ready && !(vif.res_valid && vif.res_ready))
        fail("job_ready high while a job is in progress");
      if (vif.res_valid && last_time < 0) last_time = tb.cycle - job_cycle;
      if (vif.res_valid && vif.res_ready) begin
        if (expected.size() == 0) fail("result with no job outstanding");
        else compare(vif.res_desc, expected.pop_front());
        seen.push_back(vif.res_desc);
        result_cycle.push_back(last_time);
        result_wait.push_back(ring_wait);
        results++;
        busy = 0;
      end
      vif.res_ready <= (rng.range(1, 100) <= res_ready_percent);
    end
  endtask

endclass

`endif
