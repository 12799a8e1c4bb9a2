// Directed PM-mode cases for the acquisition unit against a chip-pattern reference
module bdg_acq_pm_smoke_tb;
  import bdg_pkg::*;
  import bdg_acq_tb_pkg::*;

  localparam int MaxFft = 1024;
  localparam real ClockPeriod = 2.353;
  localparam real Pi = 3.141592653589793;
  localparam longint PairMax = 64'h0000_000F_FFFF_FFFF;

  // Reference of the PM search, built on the PSK model's segment sums and FFT
  class pm_reference extends bdg_acq_model;
    longint pair_mag[];
    int chip_count;

    function new(int max_fft = 1024);
      super.new(max_fft);
    endfunction

    function longint pair_value(int h, int b);
      if (h < 0 || h >= hyps - 1) return 0;
      b = (b + fft_size) % fft_size;
      if (!searched_bin(b)) return 0;
      return pair_mag[h*fft_size+b];
    endfunction

    function void search_pm(bdg_desc_t job, bit [23:0] poly, bit [23:0] seed, int window_i[],
                            int window_q[], output bdg_desc_t result);
      bit [23:0] state;
      int nsc;
      int pairs;
      int hc;
      int r;
      int k;
      int pos;
      longint fbin;
      longint noise;
      longint x;
      longint y;
      longint cm_i;
      longint cm_q;
      longint cp_i;
      longint cp_q;
      longint c0_i;
      longint c0_q;
      logic [127:0] lhs;
      logic [127:0] rhs;
      logic [127:0] time_product;
      longint freq_product;
      bit [15:0] z;
      bit detect;

      set_profile(job.prof.acq, job.prof.carrier);
      nsc = job.prof.carrier.sc_cycles;
      if (nsc < 1) nsc = 1;
      if (nsc > 16) nsc = 16;
      chip_count = 2 * nsc * job.prof.acq.preamble_len;
      if (chip_count > 8192) chip_count = 8192;
      preamble_len = chip_count;
      segments = (chip_count + seg_len - 1) / seg_len;

      // Chip pattern: the symbol's bit, flipped on odd chips
      chips = new[chip_count];
      state = seed;
      for (int c = 0; c < chip_count; c++) begin
        chips[c] = state[0] ^ bit'(c % 2);
        if (c % (2 * nsc) == 2 * nsc - 1) state = (state >> 1) ^ (state[0] ? poly : 24'h0);
      end
      sample_i = window_i;
      sample_q = window_q;
      run_cells(0);

      // Pair cells and the peak in delivery order
      pairs = hyps - 1;
      pair_mag = new[pairs * fft_size];
      for (int h = 0; h < pairs; h++)
      for (int b = 0; b < fft_size; b++) begin
        longint sum;
        sum = cell_mag[h*fft_size+b] + cell_mag[(h+1)*fft_size+b];
        pair_mag[h*fft_size+b] = (sum > PairMax) ? PairMax : sum;
      end
      peak_mag = -1;
      peak_hyp = 0;
      peak_bin = 0;
      mag_sum = 0;
      cells = 0;
      for (int h = 0; h < pairs; h++)
      for (int t = 0; t < fft_size; t++) begin
        int b;
        b = bitrev(t, fft_log2);
        if (!searched_bin(b)) continue;
        cells++;
        mag_sum += pair_mag[h*fft_size+b];
        if (pair_mag[h*fft_size+b] > peak_mag) begin
          peak_mag = pair_mag[h*fft_size+b];
          peak_hyp = h;
          peak_bin = b;
        end
      end

      // CFAR on pair cells and the frequency fraction
      hood = peak_mag + pair_value(peak_hyp - 1, peak_bin) + pair_value(peak_hyp + 1, peak_bin) +
          pair_value(peak_hyp, peak_bin - 1) + pair_value(peak_hyp, peak_bin + 1);
      lhs = 128'(256) * 128'(cells) * 128'(peak_mag);
      rhs = 128'(job.prof.acq.cfar_alpha) * 128'(mag_sum - hood);
      detect = lhs > rhs;
      frac_f = parabola(pair_value(peak_hyp, peak_bin - 1), peak_mag,
                        pair_value(peak_hyp, peak_bin + 1));

      // Chip timing from the signed cells around the larger cell of the pair
      hc = (cell_mag[peak_hyp*fft_size+peak_bin] >= cell_mag[(peak_hyp+1)*fft_size+peak_bin]) ?
          peak_hyp : peak_hyp + 1;
      c0_i = cell_i[hc*fft_size+peak_bin];
      c0_q = cell_q[hc*fft_size+peak_bin];
      cm_i = (hc > 0) ? cell_i[(hc-1)*fft_size+peak_bin] : 0;
      cm_q = (hc > 0) ? cell_q[(hc-1)*fft_size+peak_bin] : 0;
      cp_i = (hc < hyps - 1) ? cell_i[(hc+1)*fft_size+peak_bin] : 0;
      cp_q = (hc < hyps - 1) ? cell_q[(hc+1)*fft_size+peak_bin] : 0;
      y = (cm_i - cp_i) * c0_i + (cm_q - cp_q) * c0_q;
      x = 2 * (c0_i * c0_i + c0_q * c0_q);
      k = 0;
      while ((x >>> k) >= 131072 || (y >>> k) >= 131072 || (y >>> k) < -131072) k++;
      z   = cordic(int'(x >>> k), int'(y >>> k));
      r   = (x == 0) ? 0 : ((int'($signed(z)) + 32) >>> 6);
      pos = 256 * hc - r;
      if (pos < 0) pos = 0;
      if (pos > 524287) pos = 524287;

      fbin = 256 * longint'(signed_bin(peak_bin)) + frac_f;
      freq_product = (fbin * longint'(job.prof.acq.freq_scale)) >>> 8;
      noise = (mag_sum - hood) / cells;
      time_product = (128'(pos) * 128'(job.prof.sample_period)) >> 24;

      result = job;
      result.acq.detect = detect;
      result.acq.index = RING_INDEX_W'(pos >> 8);
      result.acq.index_frac = 8'(pos % 256);
      result.acq.freq = 32'(freq_product);
      result.acq.phase = cordic(int'(c0_i), int'(c0_q));
      result.acq.amplitude = 16'((isqrt(peak_mag) > 65535) ? 65535 : isqrt(peak_mag));
      result.acq.peak = (peak_mag > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(peak_mag);
      result.acq.noise = (noise > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(noise);
      result.acq.peak_bin = 10'(peak_bin);
      result.acq.peak_hyp = 11'(peak_hyp);
      result.acq.arrival_time = job.win_time + 64'(time_product);
      result.flags.no_detect = !detect;
    endfunction
  endclass

  bdg_acq_tb_if tb ();
  bdg_acq_if ring ();
  bdg_cfg_if cfg ();
  bdg_evt_if evt ();

  bdg_acq #(
      .MAX_FFT(MaxFft)
  ) dut (
      .clk  (tb.clk),
      .rst_n(tb.rst_n),
      .ring (ring),
      .cfg  (cfg),
      .evt  (evt)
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

  bdg_rng rng;
  pm_reference reference;
  int checks;
  int errors;
  bit [23:0] pre_poly = 24'h00B400;
  bit [23:0] pre_seed = 24'h00ACE1;
  int window_i[];
  int window_q[];

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) begin
      errors++;
      $error("acq pm: %s", text);
    end
  endfunction

  // Ring: one request at a time, the samples at one per clock
  int stream_left;
  int stream_index;

  function automatic bdg_sample_t window_sample(int index);
    bdg_sample_t sample;
    sample.i = 12'(window_i[index]);
    sample.q = 12'(window_q[index]);
    return sample;
  endfunction

  always @(posedge tb.clk) begin
    if (!tb.rst_n) begin
      stream_left   <= 0;
      ring.rd_valid <= 1'b0;
      ring.rd_last  <= 1'b0;
    end else begin
      if (ring.req_valid && ring.req_ready) begin
        stream_left <= int'(ring.req_count);
        stream_index <= int'(ring.req_start);
        ring.rd_valid <= 1'b1;
        ring.rd_sample <= window_sample(int'(ring.req_start));
        ring.rd_last <= ring.req_count == 1;
      end else if (ring.rd_valid && ring.rd_ready) begin
        if (stream_left == 1) begin
          ring.rd_valid <= 1'b0;
          ring.rd_last  <= 1'b0;
          stream_left   <= 0;
        end else begin
          stream_left <= stream_left - 1;
          stream_index <= stream_index + 1;
          ring.rd_sample <= window_sample(stream_index + 1);
          ring.rd_last <= stream_left == 2;
        end
      end
    end
  end

  // PM window: residual carrier plus the data arm through the subcarrier's
  // fundamental, with the first preamble chip centred on sample start
  task automatic make_window(int nsc, int preamble_len, int length, real start, real freq_chip,
                             real amplitude, real noise_sigma);
    bit [23:0] state;
    int symbol_bits[int];
    real phase;
    real carrier_arm;
    real data_arm;
    real modulation;
    real t;
    real angle;
    real sample_re;
    real sample_im;
    int chip;
    int symbol;
    int d;

    phase = rng.uniform_range(-Pi, Pi);
    modulation = 1.2;
    carrier_arm = amplitude * $cos(modulation);
    data_arm = amplitude * $sin(modulation);
    state = pre_seed;
    for (int n = 0; n < preamble_len; n++) begin
      symbol_bits[n] = state[0];
      state = (state >> 1) ^ (state[0] ? pre_poly : 24'h0);
    end
    window_i = new[length];
    window_q = new[length];
    for (int s = 0; s < length; s++) begin
      t = (real'(s) - start) / 2.0 + 0.5;
      chip = int'($floor(t));
      symbol = (chip >= 0) ? chip / (2 * nsc) : -1 - ((-chip - 1) / (2 * nsc));
      if (!symbol_bits.exists(symbol)) symbol_bits[symbol] = rng.bit1();
      d = symbol_bits[symbol] ? -1 : 1;
      angle = 2.0 * Pi * freq_chip * t + phase;
      sample_re = carrier_arm;
      sample_im = data_arm * real'(d) * (4.0 / Pi) * $sin(Pi * t);
      window_i[s] = int'($floor(sample_re * $cos(angle) - sample_im * $sin(angle) +
                                noise_sigma * rng.gauss() + 0.5));
      window_q[s] = int'($floor(sample_re * $sin(angle) + sample_im * $cos(angle) +
                                noise_sigma * rng.gauss() + 0.5));
      if (window_i[s] > 2047) window_i[s] = 2047;
      if (window_i[s] < -2048) window_i[s] = -2048;
      if (window_q[s] > 2047) window_q[s] = 2047;
      if (window_q[s] < -2048) window_q[s] = -2048;
    end
  endtask

  task automatic run_case(int nsc, int preamble_len, int seg_len, int fft_log2, int win_sym,
                          int bin_limit, real start, real freq_bins, real amplitude = 600.0,
                          int sc_field = -1, real noise_sigma = 20.0, bit plausible = 1);
    bdg_desc_t desc;
    bdg_desc_t want;
    bdg_desc_t seen;
    bit [$bits(bdg_desc_t)-1:0] raw;
    int passes;
    int chip_count;
    int length;
    int fft_size;
    longint taken;
    longint clocks;
    longint expect_clocks;
    real estimate;
    real freq_estimate;
    real freq_chip;

    fft_size = 1 << fft_log2;
    passes = win_sym >> 5;
    chip_count = 2 * nsc * preamble_len;
    length = 64 * passes + 2 * chip_count + 64;
    freq_chip = freq_bins / real'(fft_size * seg_len);
    make_window(nsc, preamble_len, length, start, freq_chip, amplitude,
                (amplitude > 0.0) ? noise_sigma : 0.0);

    for (int b = 0; b < $bits(bdg_desc_t); b += 32) raw[b+:32] = 32'(rng.next());
    desc = raw;
    desc.kind = DESC_START;
    desc.skip = 1'b0;
    desc.acq = '0;
    desc.prof.carrier.mode = CARRIER_PM;
    desc.prof.carrier.sc_cycles = 5'((sc_field < 0) ? nsc : sc_field);
    desc.prof.acq.preamble_len = 14'(preamble_len);
    desc.prof.acq.seg_len = 7'(seg_len);
    desc.prof.acq.fft_log2 = 4'(fft_log2);
    desc.prof.acq.win_sym = 11'(win_sym);
    desc.prof.acq.bin_limit = 10'(bin_limit);
    desc.prof.acq.cfar_alpha = 16'(256 * 20);
    desc.prof.acq.freq_scale = 32'(longint'(4294967296.0 / real'(fft_size * seg_len) + 0.5));
    desc.prof.sample_period = 32'(rng.range(1 << 16, 200 << 16));
    reference.search_pm(desc, pre_poly, pre_seed, window_i, window_q, want);

    cfg.cfg.pre_poly <= pre_poly;
    cfg.cfg.pre_seed <= pre_seed;
    ring.job_desc <= desc;
    ring.job_valid <= 1'b1;
    do @(posedge tb.clk); while (!ring.job_ready);
    taken = tb.cycle;
    ring.job_valid <= 1'b0;
    do @(posedge tb.clk); while (!ring.res_valid);
    clocks = tb.cycle - taken;
    seen = ring.res_desc;

    // Exact result and time against the reference
    expect_clocks = 115 + longint'(passes) * (2 * chip_count + 64 + 65 * fft_size + 60);
    check(seen.acq == want.acq, $sformatf(
          "Nsc=%0d P=%0d L=%0d N=%0d W=%0d: acq %p, expected %p",
          nsc,
          preamble_len,
          seg_len,
          fft_size,
          win_sym,
          seen.acq,
          want.acq
          ));
    check(seen.flags == want.flags, "flags differ from the reference");
    check(clocks == expect_clocks, $sformatf(
          "acquisition time %0d clocks, expected %0d", clocks, expect_clocks));

    // Plausibility against the stimulus
    estimate = real'(seen.acq.index) + real'(seen.acq.index_frac) / 256.0;
    if (plausible && amplitude == 0.0) begin
      check(!seen.acq.detect && seen.acq.index == 0 && seen.acq.index_frac == 0,
            "an empty window gave a detection or a position");
    end else if (plausible) begin
      freq_estimate = real'($signed(seen.acq.freq)) / 4294967296.0;
      check(seen.acq.detect, "not detected");
      check(estimate - start < 0.25 && start - estimate < 0.25, $sformatf(
            "start %0.3f samples, stimulus %0.3f", estimate, start));
      check(
          (freq_estimate - freq_chip) * real'(fft_size * seg_len) < 0.5 &&
                (freq_chip - freq_estimate) * real'(fft_size * seg_len) < 0.5,
          $sformatf("frequency %g cycles per chip, stimulus %g", freq_estimate, freq_chip));
    end
    $display("acq pm: Nsc=%0d P=%0d L=%0d N=%0d W=%0d start %0.3f found %0.3f, %0d clocks", nsc,
             preamble_len, seg_len, fft_size, win_sym, start, estimate, clocks);

    ring.res_ready <= 1'b1;
    @(posedge tb.clk);
    ring.res_ready <= 1'b0;
    @(posedge tb.clk);
  endtask

  initial begin
    rng = new(41);
    reference = new(MaxFft);
    tb.rst_n = 1'b0;
    ring.job_valid = 1'b0;
    ring.req_ready = 1'b1;
    ring.res_ready = 1'b0;
    cfg.cfg = '0;
    repeat (4) @(posedge tb.clk);
    tb.rst_n <= 1'b1;
    @(posedge tb.clk);

    // Quarter-chip and off-grid starts, a pair across a pass boundary, N = 1 and N = 16
    run_case(2, 256, 16, 6, 32, 20, 21.5, 3.3);
    run_case(1, 256, 8, 6, 32, 31, 40.25, -7.6);
    run_case(4, 256, 32, 6, 64, 31, 63.5, 1.2);
    run_case(16, 256, 64, 7, 32, 40, 10.8, 10.45);
    run_case(8, 256, 64, 6, 64, 31, 0.1, -2.5);

    // Last hypothesis, subcarrier field clamped from 0 and from 20, and an empty window
    run_case(2, 256, 16, 6, 32, 20, 62.8, 0.0);
    run_case(1, 256, 16, 6, 32, 20, 30.6, 4.0, 600.0, 0);
    run_case(16, 256, 64, 7, 32, 40, 5.2, -3.0, 600.0, 20);
    run_case(4, 256, 32, 6, 32, 31, 10.0, 0.0, 0.0);

    // Random geometry near the detection limit, exact results only
    for (int trial = 0; trial < 12; trial++) begin
      int nsc;
      int seg_len;
      int fft_log2;
      int win_sym;
      int sizes[6];
      sizes = '{1, 2, 3, 5, 8, 16};
      nsc = sizes[rng.range(0, 5)];
      fft_log2 = rng.range(6, 7);
      seg_len = rng.range(8, 64);
      while ((2 * nsc * 256 + seg_len - 1) / seg_len > (1 << fft_log2)) seg_len++;
      win_sym = 32 * rng.range(1, 2);
      run_case(nsc, 256, seg_len, fft_log2, win_sym, rng.range(4, 31), rng.uniform_range(
               0.0, real'(2 * win_sym - 1)), rng.uniform_range(-3.0, 3.0), 60.0, -1,
               rng.uniform_range(150.0, 400.0), 0);
    end

    if (errors == 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
