// Acquisition on the combined stream, read from a store in place of the capture ring

// The acquisition case of the requirements: P = 1,024, L = 16, N = 128, W = 64 symbols and
// 63 bins either side, CFAR set for a design false-alarm rate of 0.1%
localparam int Preamble = 1024;
localparam int Segment = 16;
localparam int FftLog2 = 7;
localparam int Window = 64;
localparam int BinLimit = 63;
localparam real DesignFalseAlarm = 0.001;
localparam int Passes = Window / 32;
localparam int WindowSamples = 64 * Passes + 2 * Preamble + 64;
localparam bit [23:0] PrePoly = 24'h00B400;
localparam bit [23:0] PreSeed = 24'h00ACE1;

function automatic int target_alpha();
  real cells;
  cells = real'(2 * Window) * real'(2 * BinLimit + 1);
  return int'($floor(256.0 * $ln(cells / DesignFalseAlarm) + 0.5));
endfunction

// Combined window samples by trial, complete at the window's eow
int store_i[int][$];
int store_q[int][$];
bit store_done[int];
int collect_id = -1;
int collect_trial = -1;

always @(posedge clk) begin
  if (rx_rst_n && win.valid && win.in_win && int'(win.burst_id) == collect_id) begin
    store_i[collect_trial].push_back(int'(win.sample.i));
    store_q[collect_trial].push_back(int'(win.sample.q));
  end
  if (rx_rst_n && win.eow && collect_id >= 0) store_done[collect_trial] = 1;
end

// Ring reads of the job being searched, one sample per clock
int job_id;
bit streaming;
int stream_next;
int stream_end;

always @(posedge clk) begin
  if (!rst_n) begin
    ring.req_ready <= 1'b0;
    ring.rd_valid  <= 1'b0;
    ring.rd_last   <= 1'b0;
    ring.rd_sample <= '0;
    streaming = 0;
  end else begin
    if (ring.rd_valid && ring.rd_ready) begin
      stream_next++;
      if (stream_next == stream_end) streaming = 0;
    end
    if (ring.req_valid && ring.req_ready) begin
      streaming   = 1;
      stream_next = int'(ring.req_start);
      stream_end  = int'(ring.req_start) + int'(ring.req_count);
    end
    ring.req_ready <= !streaming;
    if (streaming) begin
      ring.rd_valid <= 1'b1;
      ring.rd_last  <= (stream_next == stream_end - 1);
      if (stream_next < store_i[job_id].size()) begin
        ring.rd_sample.i <= SAMPLE_W'(store_i[job_id][stream_next]);
        ring.rd_sample.q <= SAMPLE_W'(store_q[job_id][stream_next]);
      end else ring.rd_sample <= '0;
    end else begin
      ring.rd_valid  <= 1'b0;
      ring.rd_last   <= 1'b0;
      ring.rd_sample <= '0;
    end
  end
end

// Search of one stored window; returns the unit's result
task automatic search(int id, int trial, output bdg_desc_t result);
  bdg_desc_t desc;
  longint waited;
  desc = '0;
  desc.kind = DESC_START;
  desc.burst_id = BURST_ID_W'(id);
  desc.prof.acq.preamble_len = 14'(Preamble);
  desc.prof.acq.seg_len = 7'(Segment);
  desc.prof.acq.fft_log2 = 4'(FftLog2);
  desc.prof.acq.win_sym = 11'(Window);
  desc.prof.acq.bin_limit = 10'(BinLimit);
  desc.prof.acq.cfar_alpha = 16'(target_alpha());
  desc.prof.acq.freq_scale = 32'(longint'(4294967296.0 / real'((1 << FftLog2) * Segment) + 0.5));
  desc.prof.carrier.mode = CARRIER_PSK;
  desc.prof.carrier.sc_cycles = SC_CYCLES_W'(1);
  desc.prof.sample_period = 32'(longint'(real'(decim()) * real'(rate_den) / real'(rate_num) * 65536.0));
  job_id = trial;
  @(posedge clk);
  ring.job_desc  <= desc;
  ring.job_valid <= 1'b1;
  do @(posedge clk); while (!ring.job_ready);
  ring.job_valid <= 1'b0;
  waited = 0;
  ring.res_ready <= 1'b1;
  do begin
    @(posedge clk);
    waited++;
    if (waited > 200_000) $fatal(1, "watchdog: no acquisition result for window %0d", id);
  end while (!ring.res_valid);
  result = ring.res_desc;
  checks++;
  if (int'(result.burst_id) != id)
    fail($sformatf("result for burst %0d, %0d searched", result.burst_id, id));
endtask

// Trial shards as in the acquisition unit's own targets: +shards=N with +shard=I runs share
// I and writes its tallies to +shard_dir, +shards=N alone reads them and judges
int shards = 0;
int shard = -1;
string shard_dir = ".";

function automatic bit combining();
  return shards > 0 && shard < 0;
endfunction

function automatic int shard_trials(int total);
  if (shards == 0) return total;
  if (combining()) return 0;
  return (shard + 1) * total / shards - shard * total / shards;
endfunction

function automatic bit shard_exchange(int total, inout int located, inout int detected,
                                      inout int alarms, inout int fallbacks,
                                      inout real freq_square);
  int handle;
  int fields;
  int index;
  int count;
  int values[5];
  real square;
  string path;
  int trials_read;
  if (shards == 0) return 1;
  if (!combining()) begin
    path   = $sformatf("%s/shard_%0d.txt", shard_dir, shard);
    handle = $fopen(path, "w");
    if (handle == 0) begin
      fail($sformatf("cannot write %s", path));
      return 0;
    end
    $fdisplay(handle, "shard %0d of %0d: %0d %0d %0d %0d %0d %0.12f", shard, shards, shard_trials(
              total), located, detected, alarms, fallbacks, freq_square);
    $fclose(handle);
    $display("shard %0d of %0d: %0d trials of each kind written to %s", shard, shards,
             shard_trials(total), path);
    return 0;
  end
  trials_read = 0;
  for (int part = 0; part < shards; part++) begin
    path   = $sformatf("%s/shard_%0d.txt", shard_dir, part);
    handle = $fopen(path, "r");
    checks++;
    if (handle == 0) begin
      fail($sformatf("shard %0d of %0d has no result (%s)", part, shards, path));
      continue;
    end
    fields = $fscanf(
        handle,
        "shard %d of %d: %d %d %d %d %d %f",
        index,
        count,
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        square
    );
    $fclose(handle);
    if (fields != 8 || index != part || count != shards) begin
      fail($sformatf("shard %0d of %0d: unreadable result in %s", part, shards, path));
      continue;
    end
    trials_read += values[0];
    located += values[1];
    detected += values[2];
    alarms += values[3];
    fallbacks += values[4];
    freq_square += square;
  end
  checks++;
  if (trials_read != total) fail($sformatf("the shards ran %0d trials of %0d", trials_read, total));
  $display("%0d shards combined: %0d trials of each kind", shards, trials_read);
  return 1;
endfunction

// Preamble of the LFSR, then data, BPSK on I as the acquisition unit expects
function automatic void add_preamble(real start, real freq, real phase);
  cmb_burst burst = new();
  bit [23:0] state;
  burst.start = start;
  burst.freq = freq;
  burst.phase = phase;
  burst.re = new[Preamble + 64];
  burst.im = new[Preamble + 64];
  state = PreSeed;
  for (int k = 0; k < Preamble + 64; k++) begin
    if (k < Preamble) begin
      burst.re[k] = state[0] ? -1.0 : 1.0;
      state = (state >> 1) ^ (state[0] ? PrePoly : 24'h0);
    end else burst.re[k] = rng.bit1() ? -1.0 : 1.0;
    burst.im[k] = 0.0;
  end
  src.bursts.push_back(burst);
endfunction

int spacing;

initial begin
  ring.job_valid = 1'b0;
  ring.job_desc = '0;
  ring.res_ready = 1'b0;
  acq_cfg.cfg = '0;
  acq_cfg.cfg.pre_poly = PrePoly;
  acq_cfg.cfg.pre_seed = PreSeed;
end

task automatic run_acq_case();
  bdg_cmb_cfg_t cfg;
  bdg_cmb_model_t model;
  bdg_desc_t result;
  int w_a;
  int w_b;
  int count;
  int located;
  int detected;
  int alarms;
  int fallbacks;
  real freq_square;
  real fringe_limit;
  real position;
  real error_bins;
  longint n_open;
  longint n_first;
  longint train_start;
  int blocks_start;
  int lock_at;
  int id;
  real burst_at[int];
  real freq_of[int];
  int captured[$];
  bit combined_of[int];
  real error_of[int];
  longint first_of[int];

  void'($value$plusargs("shards=%d", shards));
  void'($value$plusargs("shard=%d", shard));
  void'($value$plusargs("shard_dir=%s", shard_dir));
  if (shards > 0 && shard >= 0) rng.reseed(rng.next() + 64'(shard + 1) * 64'hD1B5_4A32_D192_ED03);
  if (!$value$plusargs("spacing=%d", spacing)) spacing = 4800;

  located = 0;
  detected = 0;
  alarms = 0;
  fallbacks = 0;
  freq_square = 0.0;
  count = shard_trials(trials);

  if (!combining()) begin
    fringe_limit = 0.9 * 2147483647.0 / 281474976710656.0 * real'(rate_den) / real'(rate_num);
    tau_true = rng.uniform_range(-real'(d_ref) + 256.0, real'(d_ref) - 256.0);
    fringe_true = rng.uniform_range(-fringe_limit, fringe_limit);
    src = new(rng, 4.0, 0.35);
    src.amp_a = src.amplitude(esn0_a_db);
    src.amp_b = src.amp_a;
    src.tau0 = tau_true;
    src.theta0 = rng.uniform();
    src.fringe = fringe_true;
    $display(
        "combined acquisition: each branch at Es/N0 %0.1f dB, tau %0.2f samples, fringe %0.4g cycles/sample, B skew %0d clocks, %0d trials of each kind",
        esn0_a_db, tau_true, fringe_true, skew, count);

    // Lock on a continuous signal in a training window
    reset_all();
    w_a = 23170;
    w_b = 23170;
    cfg = combiner_cfg(w_a, w_b);
    cmb_ctl.cfg <= cfg;
    wait_pairs(64);
    model = channel_model(pairs + 4096, rng.uniform_range(-0.5, 0.5), 0.0, 0.0);
    load_model(model);
    wait_pairs(2 * mark_period);
    fe_start(CMB_SOURCE_SUM, combiner_freq_scale());
    repeat (CMB_LATENCY + 4) @(posedge clk);
    a0 = start_pair - d_ref;
    train_start = a_next + longint'($ceil(bdg_dsp::abs_real(tau_true))) + 256;
    src.add_random(real'(train_start),
                   (lock_blocks_max + settle_blocks + 2) * (1 << (ks_log2 + kb_log2)) / 2, 0, 0.0,
                   0.0);
    while (a0 + output_centre(out_a) < train_start + 256) @(posedge clk);
    fe_open(1);
    blocks_start = blocks_now();
    while (!cmb_ctl.status.locked && blocks_now() - blocks_start < lock_blocks_max) @(posedge clk);
    checks++;
    if (!cmb_ctl.status.locked)
      fail($sformatf("no lock after %0d blocks of training", blocks_now() - blocks_start));
    else begin
      lock_at = blocks_now() - blocks_start;
      $display("locked after %0d blocks of %0d pairs", lock_at, 1 << (ks_log2 + kb_log2));
      while (blocks_now() - blocks_start < lock_at + settle_blocks) @(posedge clk);
      $display("theta error %0.4f cycles after %0d more blocks", theta_error(), settle_blocks);
    end
    fe_close();

    // The training signal ends here, and the trial bursts are placed beyond what either
    // port has sent. Detection trials come first, then noise-only windows.
    src.cut(0, real'(a_next > b_next ? a_next : b_next) + bdg_dsp::abs_real(tau_true) + 64.0);
    n_first = out_a +
        (longint'(d_ref) + 2 * longint'($ceil(bdg_dsp::abs_real(tau_true))) + 1024) / decim();
    for (int trial = 0; trial < count; trial++) begin
      n_open = n_first + longint'(trial) * spacing;
      begin
        burst_at[trial] = real'(a0 + output_centre(n_open)) +
            rng.uniform_range(2.0, real'(2 * Window - 3)) * decim();
        freq_of[trial] = rng.uniform_range(-real'(BinLimit), real'(BinLimit));
        add_preamble(burst_at[trial], freq_of[trial] / real'((1 << FftLog2) * Segment) / 4.0,
                     rng.uniform());
      end
    end

    fork
      for (int trial = 0; trial < 2 * count; trial++) begin
        longint open_at;
        int window_id;
        open_at   = n_first + longint'(trial) * spacing;
        window_id = 8 + trial % 240;
        while (out_a < open_at - 1 - lead()) @(posedge clk);
        collect_trial = trial;
        collect_id = window_id;
        fe_open(window_id);
        while (!sow_n.exists(
            window_id
        ) || out_a < sow_n[window_id] + WindowSamples - lead())
        @(posedge clk);
        fe_close();
        while (!store_done.exists(trial)) @(posedge clk);
        error_of[trial] = theta_error();
        collect_id = -1;
        repeat (16) @(posedge clk);
        combined_of[trial] = records.exists(window_id) &&
            records[window_id].source == CMB_SOURCE_SUM && !records[window_id].fallback;
        first_of[trial] = sow_n[window_id];
        records.delete(window_id);
        sow_n.delete(window_id);
        captured.push_back(trial);
      end
      for (int searched = 0; searched < 2 * count; searched++) begin
        int  trial;
        bit  present;
        real expected;
        while (captured.size() == 0) @(posedge clk);
        trial = captured.pop_front();
        present = trial < count;
        id = 8 + trial % 240;
        checks += 2;
        if (store_i[trial].size() < WindowSamples || store_i[trial].size() > WindowSamples + 2)
          fail($sformatf(
               "trial %0d: %0d combined samples, %0d expected",
               trial,
               store_i[trial].size(),
               WindowSamples
               ));
        if (!combined_of[trial]) begin
          fallbacks++;
          fail($sformatf("trial %0d: the window was not combined", trial));
          continue;
        end
        search(id, trial, result);
        $display("trial %0d: theta error %0.4f cycles at the window's close, detect %0d", trial,
                 error_of[trial], result.acq.detect);
        store_i.delete(trial);
        store_q.delete(trial);
        if (!present) begin
          if (result.acq.detect) alarms++;
          continue;
        end
        if (!result.acq.detect) continue;
        detected++;
        expected = (burst_at[trial] - real'(a0 + output_centre(first_of[trial]))) / real'(decim());
        position = real'(result.acq.index) + real'(result.acq.index_frac) / 256.0;
        if (position > expected + 1.0 || position < expected - 1.0) begin
          $display("trial %0d: detected at %0.2f samples for a start at %0.2f", trial, position,
                   expected);
          continue;
        end
        located++;
        error_bins = real'(result.acq.freq) / 4294967296.0 * real'(Segment << FftLog2) -
              freq_of[trial];
        freq_square += error_bins * error_bins;
      end
    join
    checks++;
    if (a_path_errors > 0) fail($sformatf("%0d pairs with a wrong A sample", a_path_errors));
  end

  if (shard_exchange(trials, located, detected, alarms, fallbacks, freq_square)) begin
    real rms;
    rms = (located > 0) ? $sqrt(freq_square / located) : 0.0;
    $display(
        "acquisition on the sum: %0d of %0d located within one sample (%0.1f%%), %0d detected, rms frequency error %0.3f bin; false alarms %0d of %0d (%0.1f%%); %0d windows not combined; alpha %0d/256",
        located, trials, 100.0 * located / trials, detected, rms, alarms, trials,
        100.0 * alarms / trials, fallbacks, target_alpha());
    checks += 4;
    if (trials < 200) fail($sformatf("%0d trials, the target needs 200", trials));
    if (located * 100 < 95 * trials)
      fail($sformatf("detection %0d of %0d, below 95%%", located, trials));
    if (located == 0 || rms >= 0.25)
      fail($sformatf("rms frequency error %0.3f bin, not under 0.25", rms));
    if (alarms * 100 > trials)
      fail($sformatf("false alarms %0d of %0d, above 1%%", alarms, trials));
  end

endtask
