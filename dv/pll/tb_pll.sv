// Carrier loop unit testbench
module tb_pll;
  import bdg_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam real PI = 3.14159265358979;
  localparam real AMPLITUDE = 8000.0;
  localparam int LOOP_DELAY = 8;
  localparam int CHECK_SYMBOLS = 64;
  localparam int PULL_IN_SEEDS = 16;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  task automatic drive_tick();
    @(posedge clk);
    #1;
  endtask

  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) in_link ();
  bdg_link_if #(.DATA_W($bits(bdg_symbol_t))) out_link ();
  bdg_hdr_if hdr ();
  bdg_cfg_if cfg ();

  bdg_pll dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_link (in_link),
      .out_link(out_link),
      .hdr     (hdr),
      .cfg     (cfg)
  );

  string test_name;
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int watchdog_limit = WATCHDOG_CYCLES;
  bdg_cfg_t cfg_value;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // Checks whose failures are reported after the whole sweep, so that a
  // sweep under Verilator, which stops at the first $error, prints every figure
  string deferred[$];

  task automatic check_later(bit ok, string what);
    checks++;
    if (!ok) deferred.push_back(what);
  endtask

  task automatic report_deferred();
    foreach (deferred[i]) fail(deferred[i]);
    deferred.delete();
  endtask

  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom() + 1.0) / 4294967297.0;
    u2 = $urandom() / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic int sat16(real value);
    int r = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return r;
  endfunction

  // Abramowitz and Stegun 7.1.26, within 1.5e-7
  function automatic real erf(real x);
    real t = 1.0 / (1.0 + 0.3275911 * (x < 0.0 ? -x : x));
    real y = 1.0 - t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (
        -1.453152027 + t * 1.061405429)))) * $exp(
        -x * x
    );
    return (x < 0.0) ? -y : y;
  endfunction

  // Suggested lock threshold of the level table's highest row at or below an Es/N0
  function automatic int suggested_threshold(real esn0);
    if (esn0 >= 10.0) return 200;
    if (esn0 >= 6.0) return 176;
    if (esn0 >= 3.0) return 150;
    if (esn0 >= 0.0) return 112;
    return 64;
  endfunction

  // ---------------------------------------------------------------------------
  // Burst description and generator
  // ---------------------------------------------------------------------------

  int  preamble_len;
  bit  qpsk;
  int  codewords;
  int  pay_symbols;
  bit  abort_burst;
  real freq;  // cycles per symbol
  real phase0;  // cycles
  real doppler_rate;
  real esn0_db;
  int  jump_at;  // symbol index of a 90 degree jump, -1 for none
  int  reset_at;  // clocks into the burst, -1 for none
  int  burst_id = 0;
  int  total;
  real ref_i                                                     [$];
  real ref_q                                                     [$];
  int  in_i                                                      [$];
  int  in_q                                                      [$];

  function automatic void generate_burst();
    logic [23:0] lfsr = cfg_value.pre_seed;
    real sigma = AMPLITUDE / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
    real a_i, a_q, ph, extra;
    ref_i.delete();
    ref_q.delete();
    in_i.delete();
    in_q.delete();
    total = preamble_len + HEADER_SYMBOLS + (abort_burst ? 0 : codewords * (UW_SYMBOLS + pay_symbols));
    extra = 0.0;
    for (int k = 0; k < total + 6; k++) begin
      int j = k - preamble_len - HEADER_SYMBOLS;
      int pos = (j >= 0) ? j % (UW_SYMBOLS + pay_symbols) : -1;
      a_q = 0.0;
      if (k < preamble_len) begin
        a_i  = lfsr[0] ? -1.0 : 1.0;
        lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
      end else if (j < 0 || k >= total) begin
        a_i = ($urandom() & 1) ? -1.0 : 1.0;
      end else if (pos < UW_SYMBOLS) begin
        a_i = cfg_value.unique_word[pos] ? -1.0 : 1.0;
      end else if (qpsk) begin
        a_i = (($urandom() & 1) ? -1.0 : 1.0) / $sqrt(2.0);
        a_q = (($urandom() & 1) ? -1.0 : 1.0) / $sqrt(2.0);
      end else begin
        a_i = ($urandom() & 1) ? -1.0 : 1.0;
      end
      if (k == jump_at) extra = 0.25;
      ph = 2.0 * PI * (phase0 + freq * k + 0.5 * doppler_rate * k * k + extra);
      ref_i.push_back(a_i);
      ref_q.push_back(a_q);
      in_i.push_back(sat16(AMPLITUDE * (a_i * $cos(ph) - a_q * $sin(ph)) + sigma * gauss()));
      in_q.push_back(sat16(AMPLITUDE * (a_i * $sin(ph) + a_q * $cos(ph)) + sigma * gauss()));
    end
  endfunction

  function automatic bdg_gain_t gain_of(real value);
    bdg_gain_t g;
    int shift = 0;
    while (value * (2.0 ** (shift + 1)) < 65535.0 && shift < 62) shift++;
    g.mant  = 16'($rtoi(value * (2.0 ** shift)));
    g.shift = 6'(shift);
    return g;
  endfunction

  // Third-order gains for a loop bandwidth bn (symbol-rate units), detector gain kd per radian
  function automatic void loop_gains(real bn, real kd, output bdg_gain_t k1, output bdg_gain_t k2,
                                     output bdg_gain_t k3);
    real wn = bn / 0.7845;
    real g1 = 2.4 * wn;
    real g2 = 2.4 * wn * wn;
    real g3 = wn * wn * wn;
    real scale = (2.0 ** 32) / (2.0 * PI * kd);
    k1 = gain_of(g1 * scale);
    k2 = gain_of(g2 * scale);
    k3 = gain_of(g3 * scale);
  endfunction

  // ---------------------------------------------------------------------------
  // Driver, header responder and sink
  // ---------------------------------------------------------------------------

  int valid_pct = 100;
  int ready_pct = 100;
  int hdr_delay = 20;

  // Stall plans, one level per clock
  bit stall_pattern = 1'b0;
  bit ready_plan[$];
  bit desc_plan[$];
  int pulse_trains = 0;

  function automatic void plan_ready_segment();
    int kind = $urandom_range(0, 9);
    int pulses = $urandom_range(20, 200);
    case (kind)
      0, 1: begin
        repeat ($urandom_range(1000, 6000)) ready_plan.push_back(1'b0);
        repeat ($urandom_range(1, 40)) ready_plan.push_back(1'b1);
      end
      2, 3, 4: begin
        pulse_trains++;
        repeat (pulses) begin
          ready_plan.push_back(1'b1);
          repeat ($urandom_range(1, 8)) ready_plan.push_back(1'b0);
        end
      end
      5, 6: repeat ($urandom_range(50, 400)) ready_plan.push_back(1'($urandom_range(0, 1)));
      default: repeat ($urandom_range(1, 300)) ready_plan.push_back(1'b1);
    endcase
  endfunction

  function automatic void plan_desc_segment();
    repeat ($urandom_range(0, 3000)) desc_plan.push_back(1'b0);
    repeat ($urandom_range(1, 20)) desc_plan.push_back(1'b1);
  endfunction

  always begin
    drive_tick();
    if (stall_pattern) begin
      if (ready_plan.size() == 0) plan_ready_segment();
      if (desc_plan.size() == 0) plan_desc_segment();
      out_link.ready = ready_plan.pop_front();
      out_link.desc_ready = desc_plan.pop_front();
    end else begin
      ready_plan.delete();
      desc_plan.delete();
      out_link.ready = ($urandom_range(0, 99) < ready_pct);
      out_link.desc_ready = ($urandom_range(0, 99) < ready_pct);
    end
  end

  always begin
    drive_tick();
    hdr.valid = 1'b0;
    if (rst_n && hdr.ready) begin
      repeat (hdr_delay) drive_tick();
      hdr.valid = 1'b1;
      hdr.burst_id = 8'(burst_id);
      hdr.abort_burst = abort_burst;
      hdr.qpsk = qpsk;
      hdr.codewords = CW_INDEX_W'(codewords);
      hdr.payload_symbols = 16'(pay_symbols);
      #1;
      while (!hdr.ready) begin
        drive_tick();
        #1;
      end
      drive_tick();
      hdr.valid = 1'b0;
    end
  end

  task automatic send_desc(bdg_desc_t d);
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

  bdg_desc_t start_desc;

  task automatic drive_burst();
    bdg_symbol_t s;
    start_desc.kind = DESC_START;
    start_desc.burst_id = 8'(burst_id);
    send_desc(start_desc);
    for (int k = 0; k < in_i.size(); k++) begin
      while ($urandom_range(0, 99) >= valid_pct) drive_tick();
      s.i = 16'(in_i[k]);
      s.q = 16'(in_q[k]);
      in_link.data = s;
      in_link.burst_id = 8'(burst_id);
      in_link.valid = 1'b1;
      #1;
      while (!in_link.ready) begin
        drive_tick();
        #1;
      end
      drive_tick();
      in_link.valid = 1'b0;
    end
    start_desc.kind = DESC_END;
    send_desc(start_desc);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  real out_i[$];
  real out_q[$];
  bdg_desc_t end_seen_desc;
  int starts = 0;
  int ends = 0;
  int in_count = 0;
  int in_first = 0;
  int in_last = 0;

  // Stall statistics
  int taken = 0;
  int most_inside = 0;
  int wait_run = 0;
  int longest_wait = 0;
  int refused_in_stall = 0;

  // Link rule state
  bit in_burst = 1'b0;
  bit data_pending = 1'b0;
  bit desc_pending = 1'b0;
  bdg_symbol_t pending_data;
  bdg_desc_t pending_desc;

  always begin
    @(posedge clk);
    #2;
    if (!rst_n) begin
      in_burst = 1'b0;
      data_pending = 1'b0;
      desc_pending = 1'b0;
      wait_run = 0;
    end else begin
      if (in_link.valid && in_link.ready) begin
        if (in_count == 0) in_first = cycle;
        in_last = cycle;
        in_count++;
        taken++;
      end

      // Valid held with its payload until accepted
      if (data_pending && (!out_link.valid || out_link.data != pending_data))
        fail("output data valid dropped or changed before it was accepted");
      if (desc_pending && (!out_link.desc_valid || out_link.desc != pending_desc))
        fail("output descriptor valid dropped or changed before it was accepted");
      data_pending = out_link.valid && !out_link.ready;
      pending_data = out_link.data;
      desc_pending = out_link.desc_valid && !out_link.desc_ready;
      pending_desc = out_link.desc;
      if (out_link.desc_valid && out_link.desc.kind == DESC_END && out_link.valid)
        fail("END and data valid together on the output");

      if (out_link.valid && out_link.ready) begin
        bdg_symbol_t s;
        s = out_link.data;
        out_i.push_back(real'($signed(s.i)));
        out_q.push_back(real'($signed(s.q)));
        if (out_link.burst_id != 8'(burst_id)) fail("output burst id");
        if (!in_burst) fail("output data beat outside START and END");
      end
      if (out_link.desc_valid && out_link.desc_ready) begin
        if (out_link.desc.kind == DESC_START) begin
          if (in_burst) fail("output START inside a burst");
          in_burst = 1'b1;
          starts++;
        end else begin
          if (!in_burst) fail("output END without START");
          in_burst = 1'b0;
          ends++;
          end_seen_desc = out_link.desc;
        end
      end

      if (out_link.valid && !out_link.ready) wait_run++;
      else wait_run = 0;
      if (wait_run > longest_wait) longest_wait = wait_run;
      if (wait_run > 100 && in_link.valid && !in_link.ready) refused_in_stall++;
      if (taken - out_i.size() > most_inside) most_inside = taken - out_i.size();
    end
  end

  // Phase error of output symbol k against the transmitted symbol, degrees
  function automatic real phase_error(int k);
    real re = out_i[k] * ref_i[k] + out_q[k] * ref_q[k];
    real im = out_q[k] * ref_i[k] - out_i[k] * ref_q[k];
    return $atan2(im, re) * 180.0 / PI;
  endfunction

  task automatic run_and_check(string label, int settle, real max_error_deg, int exp_slips,
                               int check_from, bit same_burst = 1'b0);
    real worst = 0.0;
    real err;
    real sum_sq = 0.0;
    real rms;
    real sigma_deg;
    real limit;
    int  counted = 0;
    int  bad = 0;
    out_i.delete();
    out_q.delete();
    taken = 0;
    if (!same_burst) generate_burst();
    starts = 0;
    ends   = 0;
    drive_burst();
    while (ends == 0) drive_tick();
    check(starts == 1, {label, ": one START"});
    check(out_i.size() == total, $sformatf(
          "%s: %0d symbols out, expected %0d", label, out_i.size(), total));
    // Noise alone gives an RMS phase error of about 1 / sqrt(2 Es/N0) radians
    sigma_deg = 180.0 / PI / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
    limit = (6.0 * sigma_deg > max_error_deg) ? 6.0 * sigma_deg : max_error_deg;
    for (int k = check_from; k < out_i.size() && k < total; k++) begin
      if (k >= settle) begin
        err = phase_error(k);
        if (err < 0.0) err = -err;
        if (err > worst) worst = err;
        sum_sq += err * err;
        counted++;
        checks++;
        if (err > limit) bad++;
      end
    end
    if (bad != 0)
      fail($sformatf("%s: %0d symbols beyond %.1f degrees (worst %.1f)", label, bad, limit, worst));
    rms = $sqrt(sum_sq / (counted > 0 ? counted : 1));
    check(rms < 1.25 * sigma_deg + 1.0, $sformatf(
          "%s: RMS phase error %.2f degrees against %.2f from noise", label, rms, sigma_deg));
    check(int'(end_seen_desc.res.slips) == exp_slips, $sformatf(
          "%s: slips %0d expected %0d", label, end_seen_desc.res.slips, exp_slips));
    check(end_seen_desc.flags.slip == (exp_slips != 0), {label, ": slip flag"});
    check(end_seen_desc.res.tim_rate == 32'sd77, {label, ": END fields of other units kept"});
    $display(
        "%s: RMS phase error %.2f degrees (noise alone %.2f), worst %.2f degrees, slips %0d, locked %0d, freq %0d (true %0d)",
        label, rms, sigma_deg, worst, end_seen_desc.res.slips, end_seen_desc.res.locked,
        end_seen_desc.res.pll_freq, $rtoi(freq * (2.0 ** 32)));
    burst_id++;
  endtask

  // ---------------------------------------------------------------------------
  // PM bursts: chips of a residual carrier and a data arm on the subcarrier
  // ---------------------------------------------------------------------------

  int sc_n;  // subcarrier cycles per symbol
  real mod_index;  // radians
  int lead;  // chips of the burst ahead of acquisition's chip 0 (negative: behind)
  int slip_symbol;  // symbol whose first chip is dropped or repeated, -1 for none
  int slip_dir;  // -1 drops a chip, +1 repeats one
  real seed_error = 0.02;  // acquisition's phase error, cycles
  real seed_freq_error = 0.00002;  // acquisition's frequency error, cycles per chip
  int noisy_chips = -1;  // chips from the burst's first that carry noise, -1 for all
  real chip_amplitude = AMPLITUDE;
  int scramble_from = -1;  // preamble symbols from here on carry random bits
  bit preamble_negated = 1'b0;  // the preamble's data arm sent negated
  int pm_bits[$];

  // NCO phase against the generator's carrier at every chip taken, in cycles
  real nco_error[$];
  int chip_clock[$];
  bit record_nco = 1'b0;

  always @(posedge clk) begin
    if (record_nco && rst_n && in_link.valid && in_link.ready) begin
      real err;
      err = real'(dut.theta[47:16]) / (2.0 ** 32) - (phase0 + freq * nco_error.size() +
          0.5 * doppler_rate * nco_error.size() ** 2);
      nco_error.push_back(err - $floor(err + 0.5));
      chip_clock.push_back(cycle);
    end
  end

  function automatic int pm_shift(int n);
    int s = 0;
    while ((1 << s) < 2 * n) s++;
    return s;
  endfunction

  function automatic void generate_pm_burst();
    logic [23:0] lfsr = cfg_value.pre_seed;
    real sigma = chip_amplitude / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
    real chips_i[$];
    real chips_q[$];
    real ph;
    int bit_value;
    ref_i.delete();
    ref_q.delete();
    in_i.delete();
    in_q.delete();
    pm_bits.delete();
    total = preamble_len + HEADER_SYMBOLS + (abort_burst ? 0 : codewords * (UW_SYMBOLS + pay_symbols));

    // Baseband chips of the data arm, as sent
    for (int k = 0; k < total + 6; k++) begin
      int j = k - preamble_len - HEADER_SYMBOLS;
      int pos = (j >= 0) ? j % (UW_SYMBOLS + pay_symbols) : -1;
      if (k < preamble_len) begin
        bit_value = lfsr[0] ? -1 : 1;
        lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg_value.pre_poly : 24'd0);
        if (scramble_from >= 0 && k >= scramble_from) bit_value = ($urandom() & 1) ? -1 : 1;
        if (preamble_negated) bit_value = -bit_value;
      end else if (j >= 0 && k < total && pos < UW_SYMBOLS) begin
        bit_value = cfg_value.unique_word[pos] ? -1 : 1;
      end else begin
        bit_value = ($urandom() & 1) ? -1 : 1;
      end
      pm_bits.push_back(bit_value);
      for (int c = 0; c < 2 * sc_n; c++) begin
        if (k == slip_symbol && c == 0 && slip_dir < 0) continue;
        chips_i.push_back(real'(bit_value * ((c % 2) ? -1 : 1)));
        if (k == slip_symbol && c == 0 && slip_dir > 0)
          chips_i.push_back(real'(bit_value * ((c % 2) ? -1 : 1)));
      end
    end

    // Acquisition's chip 0 is lead chips before the burst
    for (int n = 0; n < lead; n++) chips_i.push_front(($urandom() & 1) ? -1.0 : 1.0);
    for (int n = 0; n < -lead; n++) void'(chips_i.pop_front());

    // Residual carrier and data arm in quadrature, carrier phase per chip
    for (int n = 0; n < chips_i.size(); n++) begin
      real c_re = chip_amplitude * $cos(mod_index);
      real c_im = chip_amplitude * $sin(mod_index) * chips_i[n];
      real noise_i = 0.0;
      real noise_q = 0.0;
      ph = 2.0 * PI * (phase0 + freq * n + 0.5 * doppler_rate * n * n);
      if (noisy_chips < 0 || n < noisy_chips) begin
        noise_i = sigma * gauss();
        noise_q = sigma * gauss();
      end
      in_i.push_back(sat16(c_re * $cos(ph) - c_im * $sin(ph) + noise_i));
      in_q.push_back(sat16(c_re * $sin(ph) + c_im * $cos(ph) + noise_q));
    end
  endfunction

  // Third-order gains in PM: frequency and rate terms step once per symbol
  // on a per-chip frequency, so they are divided by the chips per symbol
  function automatic void pm_loop_gains(real bn, real kd, int n, output bdg_gain_t k1,
                                        output bdg_gain_t k2, output bdg_gain_t k3);
    real wn = bn / 0.7845;
    real scale = (2.0 ** 32) / (2.0 * PI * kd);
    k1 = gain_of(2.4 * wn * scale);
    k2 = gain_of(2.4 * wn * wn * scale / (2.0 * n));
    k3 = gain_of(wn * wn * wn * scale / (2.0 * n));
  endfunction

  function automatic void pm_profile(real bn_pre, real bn_trk);
    bdg_gain_t k1, k2, k3;
    real kd = chip_amplitude * $cos(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
    start_desc.prof.carrier.mode = CARRIER_PM;
    start_desc.prof.carrier.sc_cycles = SC_CYCLES_W'(sc_n);
    pm_loop_gains(bn_pre, kd, sc_n, k1, k2, k3);
    start_desc.prof.pll.pre_k1 = k1;
    start_desc.prof.pll.pre_k2 = k2;
    start_desc.prof.pll.pre_k3 = '0;
    pm_loop_gains(bn_trk, kd, sc_n, k1, k2, k3);
    start_desc.prof.pll.trk_k1 = k1;
    start_desc.prof.pll.trk_k2 = k2;
    start_desc.prof.pll.trk_k3 = k3;
    // Acquisition reports the data arm's phase on its own chip grid, half a
    // turn off for an odd lead, and the frequency per chip
    start_desc.acq.freq = 32'($rtoi((freq + seed_freq_error) * (2.0 ** 32)));
    start_desc.acq.phase = 16'($rtoi((phase0 + 0.25 + 0.5 * (lead & 1) + seed_error) * 65536.0));
  endfunction

  // Every symbol from check_from on (the header onward in the callers), except
  // those in [skip_from, skip_to), must carry its bit on the in-phase rail at
  // the expected amplitude
  task automatic pm_run_and_check(string label, int check_from, int skip_from, int skip_to,
                                  int exp_slips, bit same_burst = 1'b0);
    real amp_model = chip_amplitude * $sin(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
    real sum_amp = 0.0;
    real err;
    real worst = 0.0;
    real freq_error;
    int  counted = 0;
    int  wrong = 0;
    int  nco_off = 0;
    out_i.delete();
    out_q.delete();
    if (!same_burst) generate_pm_burst();
    starts = 0;
    ends   = 0;
    nco_error.delete();
    chip_clock.delete();
    record_nco = 1'b1;
    drive_burst();
    while (ends == 0) drive_tick();
    record_nco = 1'b0;
    check(starts == 1, {label, ": one START"});
    check(out_i.size() == total, $sformatf(
          "%s: %0d symbols out, expected %0d", label, out_i.size(), total));

    // The carrier check's turn is the NCO's only one, so from then on it
    // stays on the carrier
    for (int k = CHECK_SYMBOLS + LOOP_DELAY + 1; k < total; k++) begin
      int middle = 2 * sc_n * k + sc_n;
      if (middle >= nco_error.size()) break;
      checks++;
      if (nco_error[middle] > 0.25 || nco_error[middle] < -0.25) nco_off++;
    end
    if (nco_off != 0) fail($sformatf("%s: NCO half a turn off on %0d symbols", label, nco_off));

    for (int k = check_from; k < out_i.size() && k < total; k++) begin
      if (k >= skip_from && k < skip_to) continue;
      err = $atan2(out_q[k] * pm_bits[k], out_i[k] * pm_bits[k]) * 180.0 / PI;
      if (err < 0.0) err = -err;
      if (err > worst) worst = err;
      if (err > 30.0) wrong++;
      sum_amp += out_i[k] * pm_bits[k];
      counted++;
      checks++;
    end
    if (wrong != 0)
      fail($sformatf(
           "%s: %0d of %0d symbols beyond 30 degrees (worst %.1f)", label, wrong, counted, worst));
    sum_amp = sum_amp / (counted > 0 ? counted : 1);
    check(sum_amp > 0.9 * amp_model && sum_amp < 1.1 * amp_model, $sformatf(
          "%s: mean amplitude %.0f, model %.0f", label, sum_amp, amp_model));
    check(int'(end_seen_desc.res.slips) == exp_slips, $sformatf(
          "%s: slips %0d expected %0d", label, end_seen_desc.res.slips, exp_slips));
    check(end_seen_desc.flags.slip == (exp_slips != 0), {label, ": slip flag"});
    check(end_seen_desc.res.locked == 1'b1, {label, ": locked"});
    check(end_seen_desc.res.tim_rate == 32'sd77, {label, ": END fields of other units kept"});
    freq_error = real'(end_seen_desc.res.pll_freq) - freq * (2.0 ** 32);
    check(freq_error < 2.0e-5 * (2.0 ** 32) && freq_error > -2.0e-5 * (2.0 ** 32), $sformatf(
          "%s: frequency %0d per chip, true %0d",
          label,
          end_seen_desc.res.pll_freq,
          $rtoi(
              freq * (2.0 ** 32)
          )
          ));
    $display(
        "%s: worst %.1f degrees over %0d symbols, amplitude %.0f (model %.0f), slips %0d, locked %0d, freq %0d (true %0d)",
        label, worst, counted, sum_amp, amp_model, end_seen_desc.res.slips,
        end_seen_desc.res.locked, end_seen_desc.res.pll_freq, $rtoi(freq * (2.0 ** 32)));
    burst_id++;
  endtask

  // A PM burst near threshold: every symbol from the header on is taken as a
  // hard decision, and the errors must stay near those of the noise alone
  task automatic pm_run_and_count(string label, int exp_slips, int skip_from = 0, int skip_to = 0);
    real esn0_symbol = 2.0 * sc_n * $sin(mod_index) ** 2 * (10.0 ** (esn0_db / 10.0));
    real expected = 0.0;
    int  counted = 0;
    int  wrong = 0;
    out_i.delete();
    out_q.delete();
    generate_pm_burst();
    starts = 0;
    ends   = 0;
    drive_burst();
    while (ends == 0) drive_tick();
    check(starts == 1, {label, ": one START"});
    check(out_i.size() == total, $sformatf(
          "%s: %0d symbols out, expected %0d", label, out_i.size(), total));
    for (int k = preamble_len; k < out_i.size() && k < total; k++) begin
      if (k >= skip_from && k < skip_to) continue;
      if (out_i[k] * pm_bits[k] <= 0.0) wrong++;
      counted++;
      checks++;
    end
    // Bit error rate of BPSK, 0.5 erfc(sqrt(Es/N0)), by its upper bound
    expected = counted * $exp(-esn0_symbol) / (2.0 * $sqrt(PI * esn0_symbol));
    check(real'(wrong) < 1.5 * expected + 20.0, $sformatf(
          "%s: %0d of %0d symbols wrong, noise alone about %.0f", label, wrong, counted, expected));
    check(int'(end_seen_desc.res.slips) == exp_slips, $sformatf(
          "%s: slips %0d expected %0d", label, end_seen_desc.res.slips, exp_slips));
    check(end_seen_desc.flags.slip == (exp_slips != 0), {label, ": slip flag"});
    $display(
        "%s: %0d of %0d symbols wrong (noise alone about %.0f, Es/N0 %.1f dB), slips %0d, locked %0d",
        label, wrong, counted, expected, 10.0 * $log10(esn0_symbol), end_seen_desc.res.slips,
        end_seen_desc.res.locked);
    burst_id++;
  endtask

  // Data arm of symbol k formed t chips late on the burst's own chips, in chips
  function automatic int pm_data_arm(int k, int t);
    int sum = 0;
    for (int c = 0; c < 2 * sc_n; c++) begin
      int n = 2 * sc_n * k + t + c;
      int value = pm_bits[n/(2*sc_n)] * (((n % (2 * sc_n)) % 2) ? -1 : 1);
      sum += (c % 2) ? -value : value;
    end
    return sum;
  endfunction

  // Grouping of the header, from the magnitudes of its symbols: the offset whose data-arm
  // magnitudes fit best, and the RMS misfit of that fit and of the next best
  function automatic int header_grouping(output real misfit, output real runner_up);
    return segment_grouping(preamble_len + 4, preamble_len + HEADER_SYMBOLS - 1, misfit, runner_up);
  endfunction

  // The same fit over output symbols first to last - 1
  function automatic int segment_grouping(int first, int last, output real misfit,
                                          output real runner_up);
    int best = 0;
    int reach = (sc_n == 1) ? 1 : 2;
    real fits[5];
    misfit = -1.0;
    runner_up = -1.0;
    for (int t = -reach; t <= reach; t++) begin
      real product = 0.0;
      real power = 0.0;
      real residual = 0.0;
      real gain;
      int  count = 0;
      for (int k = first; k < last; k++) begin
        real model = real'(pm_data_arm(k, t) < 0 ? -pm_data_arm(k, t) : pm_data_arm(k, t));
        product += model * $sqrt(out_i[k] ** 2 + out_q[k] ** 2);
        power += model * model;
      end
      gain = product / power;
      for (int k = first; k < last; k++) begin
        real model = real'(pm_data_arm(k, t) < 0 ? -pm_data_arm(k, t) : pm_data_arm(k, t));
        residual += ($sqrt(out_i[k] ** 2 + out_q[k] ** 2) - gain * model) ** 2;
        count++;
      end
      fits[t+2] = $sqrt(residual / count);
    end
    for (int t = -reach; t <= reach; t++) if (fits[t+2] < fits[best+2]) best = t;
    misfit = fits[best+2];
    for (int t = -reach; t <= reach; t++) begin
      if (t != best && (runner_up < 0.0 || fits[t+2] < runner_up)) runner_up = fits[t+2];
    end
    return best;
  endfunction

  // Probability that a binomial count of n trials at rate p is at most k, and at least k. The
  // terms are stepped in logarithms, because (1 - p)^n underflows for a few thousand trials.
  function automatic void binomial_tails(int n, real p, int k, output real at_most,
                                         output real at_least);
    real log_term = real'(n) * $ln(1.0 - p);
    real term;
    at_most  = 0.0;
    at_least = 0.0;
    if (p <= 0.0) begin
      at_most  = 1.0;
      at_least = (k == 0) ? 1.0 : 0.0;
      return;
    end
    for (int j = 0; j <= n; j++) begin
      term = $exp(log_term);
      if (j <= k) at_most += term;
      if (j >= k) at_least += term;
      if (j < n) log_term += $ln(real'(n - j)) - $ln(real'(j + 1)) + $ln(p) - $ln(1.0 - p);
    end
  endfunction

  // A count must lie inside the two-sided 3-sigma range of its predicted binomial law
  task automatic check_rate(string what, int count, int trials, real rate);
    real at_most;
    real at_least;
    binomial_tails(trials, rate, count, at_most, at_least);
    check(at_most >= 0.00135 && at_least >= 0.00135, $sformatf(
          "%s: %0d of %0d, predicted %.4f (P(X <= %0d) %.2g, P(X >= %0d) %.2g)",
          what,
          count,
          trials,
          rate,
          count,
          at_most,
          count,
          at_least
          ));
    $display("%s: %0d of %0d (%.4f), predicted %.4f, expected %.1f", what, count, trials,
             real'(count) / trials, rate, rate * trials);
  endtask

  // A PM burst whose END comes keep_symbols symbols and extra_chips chips
  // after its first chip: only the whole symbols leave, each on its bit
  task automatic pm_run_truncated(string label, int keep_symbols, int extra_chips);
    real amp_model = chip_amplitude * $sin(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
    int  keep_chips = keep_symbols * 2 * sc_n + extra_chips;
    int  wrong = 0;
    real sum_amp = 0.0;
    out_i.delete();
    out_q.delete();
    generate_pm_burst();
    while (in_i.size() > keep_chips) begin
      void'(in_i.pop_back());
      void'(in_q.pop_back());
    end
    starts = 0;
    ends   = 0;
    drive_burst();
    while (ends == 0) drive_tick();
    check(starts == 1, {label, ": one START"});
    check(out_i.size() == keep_symbols, $sformatf(
          "%s: %0d symbols out, expected %0d", label, out_i.size(), keep_symbols));
    for (int k = preamble_len; k < out_i.size(); k++) begin
      if (out_i[k] * pm_bits[k] <= 0.0) wrong++;
      sum_amp += out_i[k] * pm_bits[k];
      checks++;
    end
    check(wrong == 0, $sformatf("%s: %0d symbols on the wrong bit", label, wrong));
    sum_amp = sum_amp / ((out_i.size() > preamble_len) ? out_i.size() - preamble_len : 1);
    check(sum_amp > 0.9 * amp_model && sum_amp < 1.1 * amp_model, $sformatf(
          "%s: mean amplitude %.0f, model %.0f", label, sum_amp, amp_model));
    $display("%s: %0d symbols out of %0d chips, amplitude %.0f (model %.0f)", label, out_i.size(),
             keep_chips, sum_amp, amp_model);
    burst_id++;
  endtask

  // A PM burst measured segment by segment from the header on. A segment runs
  // from one regrouping to the next (the header with unique word 0's symbols 0
  // to 62, then each payload with the next unique word's), and its grouping
  // against the sent chips comes from its magnitudes. A symbol counts as
  // inverted when its bit's side of out.i is below -1/4 of the model
  // amplitude, so the weak symbols of an odd grouping at N = 1 do not count.
  // The NCO is read at the middle chip of every symbol against the
  // generator's carrier, and it counts as half a turn off beyond a quarter
  // turn. Symbol P is left out, because the stimuli below move the chips there.
  int turned_symbols;
  int last_turned;
  int segment_first[$];
  int segment_last[$];
  int segment_offset[$];
  int segment_inverted[$];
  real segment_level[$];
  task automatic pm_measure_turn(string label);
    real amp_model = chip_amplitude * $sin(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
    int  period = UW_SYMBOLS + pay_symbols;
    int  header_end = preamble_len + HEADER_SYMBOLS;
    int  turned_after_preamble = 0;
    out_i.delete();
    out_q.delete();
    segment_first.delete();
    segment_last.delete();
    segment_offset.delete();
    segment_inverted.delete();
    segment_level.delete();
    nco_error.delete();
    chip_clock.delete();
    turned_symbols = 0;
    last_turned = -1;
    generate_pm_burst();
    starts = 0;
    ends = 0;
    record_nco = 1'b1;
    drive_burst();
    while (ends == 0) drive_tick();
    record_nco = 1'b0;
    check(out_i.size() == total, $sformatf(
          "%s: %0d symbols out, expected %0d", label, out_i.size(), total));
    if (out_i.size() != total) return;

    // Segment bounds
    segment_first.push_back(preamble_len + 1);
    segment_last.push_back(header_end + UW_SYMBOLS - 1);
    for (int c = 0; c < codewords; c++) begin
      int first = header_end + c * period + UW_SYMBOLS;
      int last = (c + 1 < codewords) ? first + period - 1 : total;
      segment_first.push_back(first);
      segment_last.push_back(last);
    end

    foreach (segment_first[s]) begin
      real misfit;
      real runner_up;
      int  offset = segment_grouping(segment_first[s] + 4, segment_last[s] - 1, misfit, runner_up);
      int  inverted = 0;
      real level = 0.0;
      for (int k = segment_first[s]; k < segment_last[s]; k++) begin
        if (out_i[k] * pm_bits[k] < -0.25 * amp_model) inverted++;
        level += out_i[k] * pm_bits[k];
      end
      level = level / (segment_last[s] - segment_first[s]) / amp_model;
      segment_offset.push_back(offset);
      segment_inverted.push_back(inverted);
      segment_level.push_back(level);
      $display(
          "%s: segment %0d (symbols %0d to %0d) grouping %0d chips, %0d inverted, mean level %.3f of the model",
          label, s, segment_first[s], segment_last[s] - 1, offset, inverted, level);
    end

    // NCO half a turn off from the carrier check's turn on
    for (int k = CHECK_SYMBOLS + LOOP_DELAY + 1; k < total; k++) begin
      int middle = 2 * sc_n * k + sc_n;
      if (middle >= nco_error.size()) break;
      if (nco_error[middle] > 0.25 || nco_error[middle] < -0.25) begin
        turned_symbols++;
        if (k >= preamble_len) turned_after_preamble++;
        last_turned = k;
      end
    end
    $display(
        "%s: NCO half a turn off on %0d symbols from symbol %0d, %0d of them from the header on, the last %0d, slips %0d, locked %0d",
        label, turned_symbols, CHECK_SYMBOLS + LOOP_DELAY + 1, turned_after_preamble, last_turned,
        end_seen_desc.res.slips, end_seen_desc.res.locked);
    burst_id++;
  endtask

  // Mean preamble detector output per radian over preamble symbols 0 to
  // window - 1, read off the loop's frequency accumulator. With g1, g3 and the
  // tracking gains at 0 and a small g2, F gains g2(e) for each of those
  // symbols and for nothing else, because END comes 8 symbols after the
  // window, so res.pll_freq less acq.freq is the sum of e. The drift that F
  // causes stays under 1e-7 cycles per chip, a few milliradians over the burst.
  task automatic pm_measure_slope(real phase_error, int window, output real slope);
    real carrier = chip_amplitude * $cos(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
    real gain = real'(start_desc.prof.pll.pre_k2.mant) / (2.0 ** start_desc.prof.pll.pre_k2.shift);
    real sum_e;
    real realized;
    int  keep_chips = (window + LOOP_DELAY) * 2 * sc_n;
    out_i.delete();
    out_q.delete();
    start_desc.acq.phase = 16'($rtoi((phase0 + 0.25 + phase_error / (2.0 * PI)) * 65536.0 + 0.5));
    realized = 2.0 * PI * (real'(start_desc.acq.phase) / 65536.0 - 0.25 - phase0);
    generate_pm_burst();
    while (in_i.size() > keep_chips) begin
      void'(in_i.pop_back());
      void'(in_q.pop_back());
    end
    starts = 0;
    ends   = 0;
    drive_burst();
    while (ends == 0) drive_tick();
    check(out_i.size() == window + LOOP_DELAY, $sformatf(
          "pm slope: %0d symbols out, expected %0d", out_i.size(), window + LOOP_DELAY));

    // An NCO ahead by phi turns the carrier arm by -phi, so e = -abs(a) sin(phi)
    sum_e = (real'(end_seen_desc.res.pll_freq) - real'($signed(start_desc.acq.freq))) / gain;
    slope = -sum_e / (window * carrier * $sin(realized));
    burst_id++;
  endtask

  // Loop delay: with no noise, no frequency error and only the phase term,
  // symbols 0 to 7 leave at the seed's phase, and symbol 8 is the first that
  // the correction of symbol 0 has turned. One NCO step is 0.35 degrees, and
  // the derotation's rounding moves a symbol by under 0.02 degrees.
  task automatic check_loop_delay(string label, bit pm_mode);
    real first_angle;
    real angle[9];
    int sign;
    out_i.delete();
    out_q.delete();
    if (pm_mode) generate_pm_burst();
    else generate_burst();
    starts = 0;
    ends   = 0;
    drive_burst();
    while (ends == 0) drive_tick();
    check(out_i.size() > 8, $sformatf("%s: %0d symbols out", label, out_i.size()));
    if (out_i.size() <= 8) return;
    for (int k = 0; k < 9; k++) begin
      sign = pm_mode ? pm_bits[k] : ((ref_i[k] < 0.0) ? -1 : 1);
      angle[k] = $atan2(out_q[k] * sign, out_i[k] * sign) * 180.0 / PI;
    end
    first_angle = angle[0];
    check(first_angle > 5.0 || first_angle < -5.0, $sformatf(
          "%s: symbol 0 at %.2f degrees, the seed error does not show", label, first_angle));
    for (int k = 1; k < 8; k++) begin
      check(angle[k] - first_angle < 0.1 && angle[k] - first_angle > -0.1, $sformatf(
            "%s: symbol %0d at %.2f degrees, symbol 0 at %.2f, before the loop delay",
            label,
            k,
            angle[k],
            first_angle
            ));
    end
    check(
        (angle[8] - first_angle) * first_angle < 0.0
          && (angle[8] - first_angle > 1.0 || angle[8] - first_angle < -1.0),
        $sformatf("%s: symbol 8 at %.2f degrees, symbol 0 at %.2f", label, angle[8], first_angle));
    $display("%s: symbols 0 to 7 at %.2f degrees, symbol 8 at %.2f", label, first_angle, angle[8]);
    burst_id++;
  endtask

  // Second half of the preamble, symbols P2 to P-2: each on its own chips and
  // with the data sign of the first search, so on its bit at full amplitude up
  // to the noise
  task automatic check_preamble_second_half(string label);
    real amp_model = chip_amplitude * $sin(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
    real sigma = chip_amplitude / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
    real noise = sigma * $sqrt(2.0 * sc_n) / (2.0 ** pm_shift(sc_n));
    real margin = (5.0 * noise > 0.1 * amp_model) ? 5.0 * noise : 0.1 * amp_model;
    real level;
    int  off = 0;
    for (int k = preamble_len / 2; k < preamble_len - 1; k++) begin
      level = out_i[k] * pm_bits[k];
      checks++;
      if (level < amp_model - margin || level > amp_model + margin) off++;
    end
    if (off != 0)
      fail($sformatf(
           "%s: %0d of %0d symbols of the preamble's second half beyond %.0f +- %.0f",
           label,
           off,
           preamble_len - 1 - preamble_len / 2,
           amp_model,
           margin
           ));
  endtask

  // Reference pass and its comparison
  real free_i[$];
  real free_q[$];
  bdg_desc_t free_end;

  task automatic keep_free_run();
    free_i   = out_i;
    free_q   = out_q;
    free_end = end_seen_desc;
  endtask

  task automatic compare_with_free_run(string label);
    int differ = 0;
    int first = -1;
    check(out_i.size() == free_i.size(), $sformatf(
          "%s: %0d symbols out, %0d without stalls", label, out_i.size(), free_i.size()));
    for (int k = 0; k < out_i.size() && k < free_i.size(); k++) begin
      checks++;
      if (out_i[k] != free_i[k] || out_q[k] != free_q[k]) begin
        if (first < 0) first = k;
        differ++;
      end
    end
    if (differ != 0) begin
      int seen_i = $rtoi(out_i[first]);
      int seen_q = $rtoi(out_q[first]);
      int free_at_i = $rtoi(free_i[first]);
      int free_at_q = $rtoi(free_q[first]);
      fail($sformatf(
           "%s: %0d symbols differ, first %0d (%0d,%0d, %0d,%0d without stalls)",
           label,
           differ,
           first,
           seen_i,
           seen_q,
           free_at_i,
           free_at_q
           ));
    end
    check(end_seen_desc.res == free_end.res && end_seen_desc.flags == free_end.flags, $sformatf(
          "%s: END results differ from the run without stalls", label));
  endtask

  // Symbols ahead of the settling point, against a looser bound
  task automatic check_early_symbols(string label, int settle, real max_error_deg);
    real err;
    for (int k = 0; k < settle && k < out_i.size(); k++) begin
      err = phase_error(k);
      if (err < 0.0) err = -err;
      check(err <= max_error_deg, $sformatf(
            "%s: symbol %0d %.1f degrees off before settling", label, k, err));
    end
  endtask

  int pm_sizes[3] = '{1, 8, 16};
  int pm_lead_sizes[5] = '{16, 16, 8, 1, 2};
  int pm_leads[5] = '{1, -2, 2, -1, 1};
  int pm_slip_sizes[4] = '{1, 1, 2, 2};
  int pm_turn_sizes[3] = '{8, 8, 2};
  int pm_half_sizes[4] = '{1, 2, 8, 16};
  int pm_half_leads[4] = '{1, -1, 2, -2};
  int pm_whole_sizes[3] = '{8, 16, 2};
  int pm_whole_leads[3] = '{1, -2, -1};
  int pm_turn_leads[3] = '{0, 1, -1};
  int pm_slip_dirs[4] = '{-1, 1, 1, -1};
  int pm_pick_sizes[6] = '{1, 1, 2, 2, 8, 8};
  int pm_pick_dirs[6] = '{1, -1, 1, -1, 1, -1};
  real pm_pick_seeds[6] = '{0.52, 0.02, 0.02, 0.52, 0.52, 0.02};
  real pm_lock_levels[3] = '{19.0, 10.0, 6.0};
  int pm_check_sizes[4] = '{1, 2, 8, 8};
  real pm_check_seeds[4] = '{0.52, 0.52, 0.52, 0.02};

  initial begin
    bdg_gain_t k1, k2, k3;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "track";
    cfg_value = '0;
    cfg_value.pre_poly = 24'h00B400;
    cfg_value.pre_seed = 24'h00ACE1;
    cfg_value.unique_word = 64'h1ACF_FC1D_5A3C_96E1;
    cfg.cfg = cfg_value;
    in_link.valid = 1'b0;
    in_link.desc_valid = 1'b0;
    in_link.data = '0;
    in_link.desc = '0;
    hdr.valid = 1'b0;
    start_desc = '0;
    start_desc.res.tim_rate = 32'sd77;
    preamble_len = 256;
    qpsk = 1'b1;
    codewords = 2;
    pay_symbols = 192;
    abort_burst = 1'b0;
    freq = 0.0031;
    phase0 = 0.13;
    doppler_rate = 0.0;
    esn0_db = 20.0;
    jump_at = -1;
    sc_n = 1;
    mod_index = 1.0;
    lead = 0;
    slip_symbol = -1;
    slip_dir = 0;
    rst_n = 1'b0;
    repeat (5) drive_tick();
    rst_n = 1'b1;
    drive_tick();

    start_desc.prof.acq.preamble_len = 14'(preamble_len);
    loop_gains(0.02, AMPLITUDE, k1, k2, k3);
    start_desc.prof.pll.pre_k1 = k1;
    start_desc.prof.pll.pre_k2 = k2;
    start_desc.prof.pll.pre_k3 = k3;
    loop_gains(0.01, AMPLITUDE * 1.4142, k1, k2, k3);
    start_desc.prof.pll.trk_k1 = k1;
    start_desc.prof.pll.trk_k2 = k2;
    start_desc.prof.pll.trk_k3 = k3;
    start_desc.prof.pll.dd_mode = 1'b1;
    start_desc.prof.pll.lock_threshold = 8'd160;
    // Seeds with a residual error, as acquisition leaves them
    start_desc.acq.freq = 32'($rtoi((freq + 0.0002) * (2.0 ** 32)));
    start_desc.acq.phase = 16'($rtoi((phase0 + 0.03) * 65536.0));

    case (test_name)
      "pm_track": begin
        // One burst each at N = 1, 8 and 16, the last with input gaps and
        // output stalls
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00021;
        lead = 0;
        slip_symbol = -1;
        foreach (pm_sizes[i]) begin
          sc_n = pm_sizes[i];
          preamble_len = (sc_n == 16) ? 256 : 300;
          start_desc.prof.acq.preamble_len = 14'(preamble_len);
          if (i == 2) begin
            valid_pct = 60;
            ready_pct = 60;
          end
          pm_profile(0.02, 0.005);
          in_count = 0;
          pm_run_and_check($sformatf("pm track N=%0d", sc_n), preamble_len, 0, 0, 0);
          if (i == 0) begin
            // One chip every two clocks, with a short wait at each search
            check(in_last - in_first <= 2 * (in_count - 1) + hdr_delay + 40 * (codewords + 2),
                  $sformatf("pm throughput: %0d chips over %0d clocks", in_count, in_last - in_first
                  ));
            $display("pm throughput: %0d chips over %0d clocks", in_count, in_last - in_first);
          end
        end
      end
      "pm_group": begin
        // Acquisition one or two chips off: the preamble searches regroup, and
        // an odd offset puts acquisition's phase half a turn off, which the
        // carrier check turns back
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = -0.00013;
        slip_symbol = -1;
        foreach (pm_leads[i]) begin
          sc_n = pm_lead_sizes[i];
          lead = pm_leads[i];
          preamble_len = 256;
          start_desc.prof.acq.preamble_len = 14'(preamble_len);
          pm_profile(0.02, 0.005);
          pm_run_and_check($sformatf("pm group N=%0d lead %0d", sc_n, lead), preamble_len, 0, 0, 0);
        end
      end
      "pm_half_turn": begin
        // Acquisition's phase 0.35 cycles out, so over the first 64 symbols
        // the loop pulls in to the far stable point and the carrier check
        // turns it back. With an odd lead the seed is another half turn off,
        // and the two cancel. The header must come out right either way.
        qpsk = 1'b0;
        mod_index = 0.93;
        freq = 0.00019;
        slip_symbol = -1;
        seed_error = 0.35;
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        foreach (pm_turn_sizes[i]) begin
          sc_n = pm_turn_sizes[i];
          lead = pm_turn_leads[i];
          pm_profile(0.02, 0.005);
          pm_run_and_check($sformatf("pm half turn N=%0d lead %0d", sc_n, lead), preamble_len, 0, 0,
                           0);
        end
      end
      "pm_preamble_grouping": begin
        // Acquisition one or two chips off: the middle search regroups, so
        // the second half of the preamble leaves on its own chips
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00009;
        slip_symbol = -1;
        preamble_len = 258;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        foreach (pm_half_sizes[i]) begin
          string label;
          sc_n  = pm_half_sizes[i];
          lead  = pm_half_leads[i];
          label = $sformatf("pm preamble N=%0d lead %0d", sc_n, lead);
          pm_profile(0.02, 0.005);
          pm_run_and_check(label, preamble_len, 0, 0, 0);
          check_preamble_second_half(label);
        end
      end
      "pm_whole_preamble": begin
        // Random bits in place of the preamble's second half, so only the
        // first half's correlations, carried into the final search, can keep
        // the grouping and give the data sign
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00013;
        slip_symbol = -1;
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        scramble_from = preamble_len / 2 + 1;
        foreach (pm_whole_sizes[i]) begin
          sc_n = pm_whole_sizes[i];
          lead = pm_whole_leads[i];
          pm_profile(0.02, 0.005);
          pm_run_and_check($sformatf("pm whole preamble N=%0d lead %0d", sc_n, lead), preamble_len,
                           0, 0, 0);
        end
      end
      "pm_uw_search_noise": begin
        // Forty unique words at N = 16 and a data-arm Es/N0 of 3 dB per
        // symbol, with the chips on acquisition's grid. Offsets of one chip
        // score within 1/32 of the right one by magnitude, so only the signed
        // score keeps every unique word from regrouping.
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00007;
        sc_n = 16;
        lead = 0;
        slip_symbol = -1;
        codewords = 40;
        pay_symbols = 16;
        // A lower level keeps the noise of -10.5 dB per chip off the rails
        chip_amplitude = 2000.0;
        esn0_db = 3.0 - 10.0 * $log10(2.0 * sc_n * $sin(mod_index) ** 2);
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        pm_profile(0.02, 0.005);
        pm_run_and_count("pm unique words at 3 dB", 0);
      end
      "pm_search": begin
        // Preamble searches at low SNR on acquisition's own grid: noise on the
        // preamble only, so the header shows the grouping that the final
        // search chose. A small index puts most of the power on the carrier
        // arm and the preamble loop is narrow, so the carrier phase noise stays
        // small, because the prediction assumes a clean derotation.
        int trial_count;
        int picks[5];
        int wrong;
        real worst_fit;
        real wrong_rate;
        real rate_early;
        real rate_late;
        real target_db;
        real chip_db;
        if (!$value$plusargs("SC_CYCLES=%d", sc_n)) sc_n = 16;
        if (!$value$plusargs("PREAMBLE=%d", preamble_len)) preamble_len = 256;
        if (!$value$plusargs("ESN0=%f", target_db)) target_db = -10.0;
        if (!$value$plusargs("TRIALS=%d", trial_count)) trial_count = 100;
        if (!$value$plusargs("WRONG_RATE=%f", wrong_rate)) $fatal(1, "pm_search needs +WRONG_RATE");
        if (!$value$plusargs("RATE_EARLY=%f", rate_early)) $fatal(1, "pm_search needs +RATE_EARLY");
        if (!$value$plusargs("RATE_LATE=%f", rate_late)) $fatal(1, "pm_search needs +RATE_LATE");
        qpsk = 1'b0;
        abort_burst = 1'b1;
        mod_index = 0.5;
        freq = 0.00007;
        lead = 0;
        slip_symbol = -1;
        seed_error = 0.0;
        seed_freq_error = 0.0;
        noisy_chips = 2 * sc_n * preamble_len;

        // Noise at most 6,000 per rail and the chips at most 4,000, clear of the rails
        chip_db = target_db - 10.0 * $log10(2.0 * sc_n * $sin(mod_index) ** 2);
        esn0_db = chip_db;
        chip_amplitude = 6000.0 * $sqrt(2.0 * (10.0 ** (chip_db / 10.0)));
        if (chip_amplitude > 4000.0) chip_amplitude = 4000.0;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        pm_profile(0.002, 0.005);
        watchdog_limit = cycle + trial_count * (6 * sc_n * (preamble_len + HEADER_SYMBOLS) + 2000) +
            100_000;
        foreach (picks[i]) picks[i] = 0;
        wrong = 0;
        worst_fit = 0.0;

        for (int trial = 0; trial < trial_count; trial++) begin
          int  grouping;
          real misfit;
          real runner_up;
          out_i.delete();
          out_q.delete();
          generate_pm_burst();
          starts = 0;
          ends   = 0;
          drive_burst();
          while (ends == 0) drive_tick();
          check(out_i.size() == total, $sformatf(
                "pm search trial %0d: %0d symbols out, expected %0d", trial, out_i.size(), total));
          grouping = header_grouping(misfit, runner_up);
          // The next best offset misses by about a sixteenth of the amplitude at N = 16
          check(misfit < 0.25 * runner_up, $sformatf(
                "pm search trial %0d: header grouping %0d undecided, misfit %.1f against %.1f",
                trial,
                grouping,
                misfit,
                runner_up
                ));
          if (misfit / runner_up > worst_fit) worst_fit = misfit / runner_up;
          picks[grouping+2]++;
          if (grouping != 0) wrong++;
          burst_id++;
        end

        $display(
            "pm search N=%0d P=%0d data arm %.2f dB: picks -2..+2 %0d %0d %0d %0d %0d, worst header fit %.3f of the next offset's",
            sc_n, preamble_len, target_db, picks[0], picks[1], picks[2], picks[3], picks[4],
            worst_fit);
        check_rate("pm search wrong grouping", wrong, trial_count, wrong_rate);
        check_rate("pm search one chip early", picks[1], trial_count, rate_early);
        check_rate("pm search one chip late", picks[3], trial_count, rate_late);
      end
      "pm_wrong_pick": begin
        // Where a wrong odd pick of the whole-preamble search leaves the unit:
        // from the header on the chips lie one chip off its grouping, and the
        // searches' correlation has the sign of an inverted data arm. The
        // preamble goes out with its data arm negated, so the searches keep
        // acquisition's grouping, and a chip is dropped or repeated at symbol
        // P. Seeds right and half a turn off (as acquisition reports an odd
        // offset) are both sent.
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00013;
        lead = 0;
        preamble_len = 256;
        preamble_negated = 1'b1;
        slip_symbol = preamble_len;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        foreach (pm_pick_sizes[i]) begin
          string label;
          sc_n = pm_pick_sizes[i];
          slip_dir = pm_pick_dirs[i];
          seed_error = pm_pick_seeds[i];
          label = $sformatf(
              "pm wrong pick N=%0d %s, seed %s",
              sc_n,
              slip_dir < 0 ? "drop" : "repeat",
              seed_error > 0.25 ? "half a turn off" : "right"
          );
          pm_profile(0.02, 0.005);
          pm_measure_turn(label);
          // A grouping r chips off keeps 1 - abs(r) / 2N of the data arm
          foreach (segment_level[s]) begin
            real expected;
            expected = 1.0 - real'((segment_offset[s] < 0) ? -segment_offset[s] :
                segment_offset[s]) / (2.0 * sc_n);
            check_later(segment_level[s] > expected - 0.1 && segment_level[s] < expected + 0.1,
                        $sformatf(
                        "%s: segment %0d at %.3f of the model amplitude, expected %.3f",
                        label,
                        s,
                        segment_level[s],
                        expected
                        ));
            if (s > 0)
              check_later(segment_offset[s] == 0, $sformatf(
                          "%s: segment %0d on a grouping %0d chips off", label, s, segment_offset[s]
                          ));
          end
          foreach (segment_inverted[s]) begin
            check_later(segment_inverted[s] == 0, $sformatf(
                        "%s: %0d symbols inverted in segment %0d", label, segment_inverted[s], s));
          end
          check_later(
              turned_symbols == 0, $sformatf(
              "%s: NCO half a turn off on %0d symbols from the header on", label, turned_symbols));
          check_later(end_seen_desc.res.locked == 1'b1, {label, ": locked"});
        end
        report_deferred();
      end
      "pm_lock_slip": begin
        // One chip dropped or repeated in codeword 0's payload at N = 1 and
        // 2, so unique word 1 is formed on the old grouping until it regroups.
        // The loop tracks, so the burst must read locked at the threshold that
        // the level table suggests for the carrier arm's Es/N0 per symbol.
        int payload0;
        qpsk = 1'b0;
        mod_index = 0.9;
        freq = 0.00017;
        lead = 0;
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        payload0 = preamble_len + HEADER_SYMBOLS + UW_SYMBOLS;
        foreach (pm_slip_sizes[i]) begin
          foreach (pm_lock_levels[j]) begin
            string label;
            real carrier_db;
            int threshold;
            carrier_db = pm_lock_levels[j];
            threshold = suggested_threshold(carrier_db);
            sc_n = pm_slip_sizes[i];
            slip_dir = pm_slip_dirs[i];
            slip_symbol = payload0 + pay_symbols / 2;
            esn0_db = carrier_db - 10.0 * $log10(2.0 * sc_n * $cos(mod_index) ** 2);
            start_desc.prof.pll.lock_threshold = 8'(threshold);
            label = $sformatf(
                "pm lock N=%0d %s, carrier arm %.0f dB, threshold %0d",
                sc_n,
                slip_dir < 0 ? "drop" : "repeat",
                carrier_db,
                threshold
            );
            pm_profile(0.02, 0.005);
            pm_run_and_count(label, 1, slip_symbol, payload0 + pay_symbols + UW_SYMBOLS);
            check_later(end_seen_desc.res.locked == 1'b1, {label, ": locked"});
          end
        end
        report_deferred();
      end
      "pm_carrier_check": begin
        // A seed half a turn off at lead 0: symbols 0 to 63 leave inverted,
        // the carrier check turns the NCO at the first chip of symbol 72, and
        // the half-turn flag rights symbols 64 to 71 before it. A right seed
        // is never turned. An aborted burst still has its header window and
        // reads locked.
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00011;
        lead = 0;
        slip_symbol = -1;
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        foreach (pm_check_sizes[i]) begin
          string label;
          int early_wrong;
          int late_wrong;
          int before_turn;
          int after_turn;
          sc_n = pm_check_sizes[i];
          seed_error = pm_check_seeds[i];
          label = $sformatf(
              "pm carrier check N=%0d seed %s",
              sc_n,
              seed_error > 0.25 ? "half a turn off" : "right"
          );
          pm_profile(0.02, 0.005);
          pm_run_and_check(label, preamble_len, 0, 0, 0);

          // Output sign by symbol against the seed
          early_wrong = 0;
          late_wrong  = 0;
          for (int k = LOOP_DELAY; k < CHECK_SYMBOLS; k++) begin
            if ((out_i[k] * pm_bits[k] < 0.0) != (seed_error > 0.25)) early_wrong++;
          end
          for (int k = CHECK_SYMBOLS; k < preamble_len; k++) begin
            if (out_i[k] * pm_bits[k] < 0.0) late_wrong++;
          end
          check(early_wrong == 0, $sformatf(
                "%s: %0d of symbols 8 to 63 on the wrong side for the seed", label, early_wrong));
          check(late_wrong == 0, $sformatf(
                "%s: %0d preamble symbols from 64 on inverted", label, late_wrong));

          // NCO at the middle chips of symbols 71 and 72
          before_turn = 2 * sc_n * (CHECK_SYMBOLS + LOOP_DELAY - 1) + sc_n;
          after_turn  = 2 * sc_n * (CHECK_SYMBOLS + LOOP_DELAY) + sc_n;
          check(
              (nco_error[before_turn] > 0.25 || nco_error[before_turn] < -0.25) ==
                    (seed_error > 0.25),
              $sformatf(
              "%s: NCO %.3f cycles off the carrier at symbol 71", label, nco_error[before_turn]));
          check(nco_error[after_turn] < 0.25 && nco_error[after_turn] > -0.25, $sformatf(
                "%s: NCO %.3f cycles off the carrier at symbol 72", label, nco_error[after_turn]));
          $display(
              "%s: NCO %.3f cycles off at symbol 71 and %.3f at 72, symbol 64 taken %0d clocks after symbol 63",
              label, nco_error[before_turn], nco_error[after_turn],
              chip_clock[2*sc_n*CHECK_SYMBOLS] - chip_clock[2*sc_n*CHECK_SYMBOLS-1]);
        end

        abort_burst = 1'b1;
        sc_n = 4;
        seed_error = 0.02;
        pm_profile(0.02, 0.005);
        pm_run_truncated("pm aborted", preamble_len + HEADER_SYMBOLS, 0);
        check(end_seen_desc.res.locked == 1'b1, "pm aborted: header window locked");
        abort_burst = 1'b0;
      end
      "pm_pull_in": begin
        // The preamble loop's pull-in at the implementation-loss settings
        // (m = 1.2 rad, N = 8, P = 512, G1 = 0.0153 and G2 = 4.46e-5 per
        // symbol, pre_k3 = 0) with acquisition's frequency 3.5 mrad per symbol
        // off and no noise. With acquisition's phase right the NCO must be
        // 0.146 rad off at symbol 256 and 0.059 rad at symbol 511, and for
        // every seed phase it must stay within 0.34 rad over symbols 256 to
        // 511 and move by at most 0.17 rad across them. These bounds are given to
        // 0.01 rad, so they are checked to the half of that.
        real kd;
        real worst_error;
        real worst_move;
        qpsk = 1'b0;
        abort_burst = 1'b1;
        sc_n = 8;
        mod_index = 1.2;
        preamble_len = 512;
        lead = 0;
        slip_symbol = -1;
        freq = 0.00013;
        esn0_db = 200.0;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        pm_profile(0.02, 0.005);
        kd = chip_amplitude * $cos(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
        start_desc.prof.pll.pre_k1 = gain_of(0.0153 * (2.0 ** 32) / (2.0 * PI * kd));
        start_desc.prof.pll.pre_k2 = gain_of(4.46e-5 * (2.0 ** 32) / (2.0 * PI * kd * 2.0 * sc_n));
        start_desc.prof.pll.pre_k3 = '0;
        worst_error = 0.0;
        worst_move = 0.0;
        for (int trial = 0; trial < 2 * PULL_IN_SEEDS; trial++) begin
          real lowest;
          real highest;
          real at_256;
          real at_511;
          real offset;
          int  sign;
          sign = (trial < PULL_IN_SEEDS) ? 1 : -1;
          offset = real'(trial % PULL_IN_SEEDS) / PULL_IN_SEEDS;
          start_desc.acq.freq =
              32'($rtoi((freq + sign * 3.5e-3 / (2.0 * PI * 2.0 * sc_n)) * (2.0 ** 32)));
          start_desc.acq.phase = 16'($rtoi((phase0 + 0.25 + offset) * 65536.0 + 0.5));
          nco_error.delete();
          chip_clock.delete();
          record_nco = 1'b1;
          pm_run_truncated(
              $sformatf(
              "pm pull-in seed %.4f cycles, frequency %s", offset, sign > 0 ? "high" : "low"),
              preamble_len + LOOP_DELAY, 0);
          record_nco = 1'b0;

          // Error in radians at the middle chip of each symbol of the window
          lowest = 10.0;
          highest = -10.0;
          for (int k = preamble_len / 2; k < preamble_len; k++) begin
            real err;
            err = 2.0 * PI * nco_error[2*sc_n*k+sc_n];
            if (err < lowest) lowest = err;
            if (err > highest) highest = err;
          end
          at_256 = 2.0 * PI * nco_error[2*sc_n*(preamble_len/2)+sc_n];
          at_511 = 2.0 * PI * nco_error[2*sc_n*(preamble_len-1)+sc_n];
          if (-lowest > worst_error) worst_error = -lowest;
          if (highest > worst_error) worst_error = highest;
          if (highest - lowest > worst_move) worst_move = highest - lowest;
          $display(
              "pm pull-in seed %.4f cycles, frequency %s: %.4f rad at 256, %.4f at 511, %.4f to %.4f",
              offset, sign > 0 ? "high" : "low", at_256, at_511, lowest, highest);
          if (trial % PULL_IN_SEEDS == 0) begin
            check(
                (at_256 < 0.0 ? -at_256 : at_256) > 0.136 &&
                      (at_256 < 0.0 ? -at_256 : at_256) < 0.156,
                $sformatf("pm pull-in: %.3f rad at symbol 256, specified 0.146", at_256));
            check(
                (at_511 < 0.0 ? -at_511 : at_511) > 0.049 &&
                      (at_511 < 0.0 ? -at_511 : at_511) < 0.069,
                $sformatf("pm pull-in: %.3f rad at symbol 511, specified 0.059", at_511));
          end
          check(highest < 0.345 && lowest > -0.345, $sformatf(
                "pm pull-in seed %.4f: %.3f to %.3f rad over symbols 256 to 511",
                offset,
                lowest,
                highest
                ));
          check(highest - lowest < 0.175, $sformatf(
                "pm pull-in seed %.4f: moved by %.3f rad over symbols 256 to 511",
                offset,
                highest - lowest
                ));
        end
        $display(
            "pm pull-in: largest error %.4f rad, largest move %.4f rad over symbols 256 to 511",
            worst_error, worst_move);
        abort_burst = 1'b0;
      end
      "pm_wrong_pick_noise": begin
        // Wrong picks by noise, as in pm_search at N = 16, P = 256 and a
        // data arm of -10 dB per symbol, with codeword 0 after the header.
        // Whatever the pick, no symbol from the header on may leave inverted
        // and the NCO must stay on the carrier. A pick one chip off is
        // regrouped at unique word 0 (one slip), and one two chips off stays
        // on its even grouping, which unique word 0 keeps (no slip).
        int trial_count;
        int picks[5];
        int failed_trials;
        real chip_db;
        real amp_model;
        if (!$value$plusargs("TRIALS=%d", trial_count)) trial_count = 200;
        qpsk = 1'b0;
        codewords = 1;
        pay_symbols = 192;
        sc_n = 16;
        preamble_len = 256;
        mod_index = 0.5;
        freq = 0.00007;
        lead = 0;
        slip_symbol = -1;
        seed_error = 0.0;
        seed_freq_error = 0.0;
        noisy_chips = 2 * sc_n * preamble_len;
        chip_db = -10.0 - 10.0 * $log10(2.0 * sc_n * $sin(mod_index) ** 2);
        esn0_db = chip_db;
        chip_amplitude = 6000.0 * $sqrt(2.0 * (10.0 ** (chip_db / 10.0)));
        if (chip_amplitude > 4000.0) chip_amplitude = 4000.0;
        amp_model = chip_amplitude * $sin(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        pm_profile(0.002, 0.005);
        watchdog_limit = cycle + trial_count * (6 * sc_n * (preamble_len + HEADER_SYMBOLS +
            UW_SYMBOLS + pay_symbols) + 4000) + 100_000;
        foreach (picks[i]) picks[i] = 0;
        failed_trials = 0;

        for (int trial = 0; trial < trial_count; trial++) begin
          int  grouping;
          int  inverted;
          int  nco_off;
          int  exp_slips;
          real misfit;
          real runner_up;
          out_i.delete();
          out_q.delete();
          generate_pm_burst();
          starts = 0;
          ends   = 0;
          nco_error.delete();
          chip_clock.delete();
          record_nco = 1'b1;
          drive_burst();
          while (ends == 0) drive_tick();
          record_nco = 1'b0;
          check_later(
              out_i.size() == total, $sformatf(
              "pm noisy pick trial %0d: %0d symbols out, expected %0d", trial, out_i.size(), total
              ));
          if (out_i.size() != total) continue;
          grouping = header_grouping(misfit, runner_up);
          picks[grouping+2]++;

          // Unique word 0's last symbol is the regrouped one, formed partly on
          // the old grouping, and on a grouping off acquisition's the header's
          // first symbol takes up to two noisy preamble chips, so both are left
          // out
          inverted = 0;
          for (int k = preamble_len + 1; k < total; k++) begin
            if (k == preamble_len + HEADER_SYMBOLS + UW_SYMBOLS - 1) continue;
            if (out_i[k] * pm_bits[k] < -0.25 * amp_model) begin
              inverted++;
              if (inverted == 1) $display("pm noisy pick trial %0d: symbol %0d inverted", trial, k);
            end
          end
          nco_off = 0;
          for (int k = CHECK_SYMBOLS + LOOP_DELAY + 1; k < total; k++) begin
            real err;
            err = nco_error[2*sc_n*k+sc_n];
            if (err > 0.25 || err < -0.25) nco_off++;
          end
          exp_slips = (grouping == 1 || grouping == -1) ? 1 : 0;
          check_later(inverted == 0 && nco_off == 0 && int'(end_seen_desc.res.slips) == exp_slips,
                      $sformatf(
                      "pm noisy pick trial %0d: grouping %0d, %0d symbols inverted, NCO off on %0d, slips %0d expected %0d",
                      trial,
                      grouping,
                      inverted,
                      nco_off,
                      end_seen_desc.res.slips,
                      exp_slips
                      ));
          if (inverted != 0 || nco_off != 0 || int'(end_seen_desc.res.slips) != exp_slips)
            failed_trials++;
          burst_id++;
        end
        $display(
            "pm noisy pick N=%0d P=%0d: picks -2..+2 %0d %0d %0d %0d %0d, %0d of %0d trials with an inverted symbol, the NCO off or a wrong slip count",
            sc_n, preamble_len, picks[0], picks[1], picks[2], picks[3], picks[4], failed_trials,
            trial_count);
        check(picks[1] + picks[3] > 0, "pm noisy pick: no odd pick to measure");
        report_deferred();
      end
      "pm_detector_slope": begin
        // Preamble detector slope at the implementation-loss point (Es/N0
        // 3 dB per symbol, m = 1.2 rad, N = 8, P = 512), where the carrier arm
        // is at -5.8 dB per symbol. Bursts cut after symbol 71 give the slope
        // over symbols 0 to 63, whole preambles the slope over 0 to P - 1, and
        // the two give the slope from symbol 64 on. Bursts alternate between
        // NCO errors of +phi and -phi, which takes the arm's rounding bias out.
        int trial_count;
        real phase_error;
        real slope;
        real early[2];
        real whole[2];
        real late;
        real late_spread;
        real sigma;
        real carrier;
        real snr;
        real sign_law;
        if (!$value$plusargs("TRIALS=%d", trial_count)) trial_count = 160;
        phase_error = 0.25;
        qpsk = 1'b0;
        abort_burst = 1'b1;
        sc_n = 8;
        mod_index = 1.2;
        preamble_len = 512;
        lead = 0;
        slip_symbol = -1;
        chip_amplitude = 2000.0;
        freq = 3000.0 / (2.0 ** 32);
        seed_freq_error = 0.0;
        esn0_db = 3.0 - 10.0 * $log10(2.0 * sc_n);
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        pm_profile(0.02, 0.005);
        start_desc.prof.pll.pre_k1 = '0;
        start_desc.prof.pll.pre_k2 = gain_of(0.004);
        start_desc.prof.pll.pre_k3 = '0;
        start_desc.prof.pll.trk_k1 = '0;
        start_desc.prof.pll.trk_k2 = '0;
        start_desc.prof.pll.trk_k3 = '0;
        watchdog_limit = cycle + trial_count * (6 * sc_n * (preamble_len + CHECK_SYMBOLS) + 4000) +
            100_000;

        // Mean and standard error of each window's slope
        foreach (early[i]) early[i] = 0.0;
        foreach (whole[i]) whole[i] = 0.0;
        for (int trial = 0; trial < trial_count; trial++) begin
          pm_measure_slope((trial % 2 != 0) ? -phase_error : phase_error, CHECK_SYMBOLS, slope);
          early[0] += slope / trial_count;
          early[1] += slope * slope / trial_count;
          pm_measure_slope((trial % 2 != 0) ? -phase_error : phase_error, preamble_len, slope);
          whole[0] += slope / trial_count;
          whole[1] += slope * slope / trial_count;
        end
        early[1] = $sqrt((early[1] - early[0] * early[0]) / (trial_count - 1));
        whole[1] = $sqrt((whole[1] - whole[0] * whole[0]) / (trial_count - 1));
        late = (preamble_len * whole[0] - CHECK_SYMBOLS * early[0]) / (preamble_len - CHECK_SYMBOLS);
        late_spread = $sqrt((preamble_len * whole[1]) ** 2 + (CHECK_SYMBOLS * early[1]) ** 2) /
            (preamble_len - CHECK_SYMBOLS);

        // sgn(a_i) a_q has the mean abs(a) sin(phi) (1 - 2 Q(abs(a) cos(phi) / sigma)), and a_q
        // abs(a) sin(phi)
        sigma = chip_amplitude / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0))) * $sqrt(2.0 * sc_n) /
            (2.0 ** pm_shift(sc_n));
        carrier = chip_amplitude * $cos(mod_index) * 2.0 * sc_n / (2.0 ** pm_shift(sc_n));
        snr = carrier * carrier / (2.0 * sigma * sigma);
        sign_law = erf(carrier * $cos(phase_error) / (sigma * $sqrt(2.0)));
        $display(
            "pm detector slope: carrier arm %.2f dB per symbol, NCO error +-%.2f rad, %0d bursts per window",
            10.0 * $log10(snr), phase_error, trial_count);
        $display(
            "pm detector slope: symbols 0 to 63 %.3f +- %.3f of abs(a), sgn(a_i) a_q law %.3f (%.3f at zero error)",
            early[0], early[1], sign_law, erf(carrier / (sigma * $sqrt(2.0))));
        $display(
            "pm detector slope: symbols 0 to %0d %.3f +- %.3f, symbols 64 to %0d %.3f +- %.3f, a_q 1",
            preamble_len - 1, whole[0], whole[1], preamble_len - 1, late, late_spread);
        check(early[1] < 0.08 && late_spread < 0.04,
              "pm detector slope: spread too wide to decide");
        check(early[0] > sign_law - 4.0 * early[1] && early[0] < sign_law + 4.0 * early[1],
              $sformatf(
              "pm detector slope over symbols 0 to 63 %.3f +- %.3f, specified %.3f",
              early[0],
              early[1],
              sign_law
              ));
        check(late > 1.0 - 4.0 * late_spread && late < 1.0 + 4.0 * late_spread, $sformatf(
              "pm detector slope from symbol 64 on %.3f +- %.3f, specified 1", late, late_spread));
      end
      "pm_slip": begin
        // One chip dropped or repeated in codeword 0's payload: the next
        // unique word regroups, counts a slip, and codeword 1 comes out right
        int payload0;
        qpsk = 1'b0;
        mod_index = 0.9;
        freq = 0.00017;
        lead = 0;
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        payload0 = preamble_len + HEADER_SYMBOLS + UW_SYMBOLS;
        foreach (pm_slip_sizes[i]) begin
          sc_n = pm_slip_sizes[i];
          start_desc.prof.pll.lock_threshold =
              8'(suggested_threshold(esn0_db + 10.0 * $log10(2.0 * sc_n * $cos(mod_index) ** 2)));
          slip_dir = pm_slip_dirs[i];
          slip_symbol = payload0 + pay_symbols / 2;
          pm_profile(0.02, 0.005);
          pm_run_and_check($sformatf("pm slip N=%0d %s", sc_n, slip_dir < 0 ? "drop" : "repeat"),
                           preamble_len, slip_symbol, payload0 + pay_symbols + UW_SYMBOLS, 1);
        end
      end
      "pm_backpressure": begin
        // A PM burst with a regrouped preamble and a chip slip, first at full
        // rate and then against the stall plans, must give the same symbols
        int payload0;
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00011;
        sc_n = 2;
        lead = 1;
        slip_dir = -1;
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        payload0 = preamble_len + HEADER_SYMBOLS + UW_SYMBOLS;
        slip_symbol = payload0 + pay_symbols / 2;
        pm_profile(0.02, 0.005);
        stall_pattern = 1'b0;
        ready_pct = 100;
        pm_run_and_check("pm free", preamble_len, slip_symbol, payload0 + pay_symbols + UW_SYMBOLS,
                         1);
        keep_free_run();
        stall_pattern = 1'b1;
        valid_pct = 70;
        pulse_trains = 0;
        longest_wait = 0;
        refused_in_stall = 0;
        pm_run_and_check("pm stalled", preamble_len, slip_symbol,
                         payload0 + pay_symbols + UW_SYMBOLS, 1, 1'b1);
        stall_pattern = 1'b0;
        compare_with_free_run("pm stalled");
        check(longest_wait >= 1000, $sformatf(
              "pm stalled: longest output stall with data waiting %0d clocks", longest_wait));
        check(refused_in_stall > 0, "pm stalled: input never held during an output stall");
      end
      "loop_delay": begin
        // The correction of symbol 0 turns symbol 8 first, in PSK and in PM
        qpsk = 1'b0;
        codewords = 1;
        pay_symbols = 64;
        freq = 0.0;
        phase0 = 0.13;
        esn0_db = 200.0;
        start_desc.acq.freq = '0;
        start_desc.acq.phase = 16'($rtoi((phase0 + 0.05) * 65536.0));
        start_desc.prof.pll.pre_k1 = gain_of(0.3 * (2.0 ** 32) / (2.0 * PI * AMPLITUDE));
        start_desc.prof.pll.pre_k2 = '0;
        start_desc.prof.pll.pre_k3 = '0;
        check_loop_delay("psk loop delay", 1'b0);

        sc_n = 2;
        lead = 0;
        slip_symbol = -1;
        mod_index = 1.0;
        seed_error = 0.05;
        pm_profile(0.02, 0.005);
        start_desc.acq.freq = '0;
        start_desc.prof.pll.pre_k1 =
            gain_of(0.3 * (2.0 ** 32) / (2.0 * PI * AMPLITUDE * $cos(mod_index)));
        start_desc.prof.pll.pre_k2 = '0;
        start_desc.prof.pll.pre_k3 = '0;
        check_loop_delay("pm loop delay N=2", 1'b1);
      end
      "pm_edges": begin
        // The longest preamble at N = 1 (2NP = 8,192 chips) one chip off
        // acquisition's grid, a burst at N = 3 cut short by END in the middle
        // of a payload symbol, one at N = 5 two chips behind, and one at
        // N = 16 two chips ahead
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00011;
        slip_symbol = -1;
        codewords = 1;
        pay_symbols = 192;
        sc_n = 1;
        lead = 1;
        preamble_len = 4096;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        pm_profile(0.02, 0.005);
        // At N = 1 and 20 dB the final frequency scattered by about 1.5e-5 of
        // a cycle per chip over six seeds, close to the check's bound of 2e-5,
        // so this burst is sent at 30 dB to keep it about the preamble length
        esn0_db = 30.0;
        pm_run_and_check("pm N=1 P=4096 lead 1", preamble_len, 0, 0, 0);
        esn0_db = 20.0;

        sc_n = 3;
        lead = 0;
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        pm_profile(0.02, 0.005);
        pm_run_truncated("pm N=3 cut", preamble_len + HEADER_SYMBOLS + UW_SYMBOLS + 40, 4);

        sc_n = 5;
        lead = -2;
        pm_profile(0.02, 0.005);
        pm_run_and_check("pm N=5 lead -2 after the cut", preamble_len, 0, 0, 0);

        // The longest symbol, 34 chips, at the preamble's regrouping
        sc_n = 16;
        lead = 2;
        pm_profile(0.02, 0.005);
        pm_run_and_check("pm N=16 lead 2", preamble_len, 0, 0, 0);

        // A burst that ends before its first lock window is complete
        sc_n = 4;
        lead = 0;
        pm_profile(0.02, 0.005);
        pm_run_truncated("pm N=4 cut in the header", preamble_len + 40, 0);
        check(end_seen_desc.res.locked == 1'b0, "pm N=4 cut in the header: no lock test, unlocked");
      end
      "pm_reset": begin
        // Reset in the middle of a PM burst's preamble search, then a PM
        // burst from the first cycle after it
        qpsk = 1'b0;
        mod_index = 1.0;
        freq = 0.00011;
        sc_n = 4;
        lead = -1;
        slip_symbol = -1;
        preamble_len = 256;
        start_desc.prof.acq.preamble_len = 14'(preamble_len);
        pm_profile(0.02, 0.005);
        generate_pm_burst();
        fork
          drive_burst();
          repeat (2 * 2 * sc_n * (preamble_len - 4)) drive_tick();
        join_any
        disable fork;
        rst_n = 1'b0;
        in_link.valid = 1'b0;
        in_link.desc_valid = 1'b0;
        repeat (3) drive_tick();
        burst_id++;
        rst_n = 1'b1;
        pm_run_and_check("pm after reset", preamble_len, 0, 0, 0);
      end
      "slip": begin
        // A 90 degree jump in codeword 1's payload: counted at unique word 2,
        // and every symbol of codeword 2 comes out right
        jump_at   = preamble_len + HEADER_SYMBOLS + UW_SYMBOLS + 100;
        valid_pct = 70;
        ready_pct = 70;
        run_and_check("slip", 0, 15.0, 1,
                      preamble_len + HEADER_SYMBOLS + UW_SYMBOLS + pay_symbols + UW_SYMBOLS);
        check(end_seen_desc.res.locked == 1'b1, "slip: locked after the correction");
      end
      "lock": begin
        // The same burst against a threshold above the best possible ratio
        // (proj never exceeds E, and noise on z_q keeps E above proj) and
        // against one well below it
        start_desc.prof.pll.lock_threshold = 8'd255;
        run_and_check("threshold 255", 64, 15.0, 0, 0);
        check(end_seen_desc.res.locked == 1'b0, "lock: not locked at threshold 255");
        start_desc.prof.pll.lock_threshold = 8'd100;
        run_and_check("threshold 100", 64, 15.0, 0, 0);
        check(end_seen_desc.res.locked == 1'b1, "lock: locked at threshold 100");
      end
      "abort": begin
        abort_burst = 1'b1;
        run_and_check("abort", 64, 15.0, 0, 0);
        abort_burst = 1'b0;
        run_and_check("after abort", 64, 15.0, 0, 0);
      end
      "bpsk_costas": begin
        qpsk = 1'b0;
        codewords = 3;
        pay_symbols = 300;
        start_desc.prof.pll.dd_mode = 1'b0;
        loop_gains(0.01, AMPLITUDE * AMPLITUDE / 16384.0, k1, k2, k3);
        start_desc.prof.pll.trk_k1 = k1;
        start_desc.prof.pll.trk_k2 = k2;
        start_desc.prof.pll.trk_k3 = k3;
        esn0_db = 12.0;
        run_and_check("bpsk costas", 64, 25.0, 0, 0);
      end
      "skip": begin
        // A burst with nothing to track passes as START and END only
        start_desc.kind = DESC_START;
        start_desc.burst_id = 8'(burst_id);
        start_desc.skip = 1'b1;
        starts = 0;
        ends = 0;
        out_i.delete();
        send_desc(start_desc);
        start_desc.kind = DESC_END;
        send_desc(start_desc);
        while (ends == 0) drive_tick();
        check(starts == 1 && out_i.size() == 0, "skip: START and END only");
        check(end_seen_desc.res.tim_rate == 32'sd77, "skip: END passed on");
        start_desc.skip = 1'b0;
        burst_id++;
        run_and_check("after skip", 64, 15.0, 0, 0);
      end
      "backpressure": begin
        // Each long burst goes through twice at full input rate, first with
        // ready held high and then against the stall plans. The loop runs in
        // the symbol domain, so both passes must give the same symbols.
        codewords   = 4;
        pay_symbols = 900;
        for (int pass = 0; pass < 3; pass++) begin
          string label;
          int exp_slips;
          int check_from;
          qpsk = (pass != 2);
          jump_at = -1;
          exp_slips = 0;
          check_from = 0;
          if (pass == 1) begin
            jump_at = preamble_len + HEADER_SYMBOLS + UW_SYMBOLS + 100;
            exp_slips = 1;
            check_from = preamble_len + HEADER_SYMBOLS + UW_SYMBOLS + pay_symbols + UW_SYMBOLS;
          end
          if (pass == 2) begin
            doppler_rate = 1.0e-7;
            esn0_db = 14.0;
          end
          label = $sformatf("backpressure %0d", pass);

          stall_pattern = 1'b0;
          ready_pct = 100;
          run_and_check({label, " free"}, 64, 20.0, exp_slips, check_from);
          keep_free_run();

          stall_pattern = 1'b1;
          pulse_trains = 0;
          longest_wait = 0;
          refused_in_stall = 0;
          most_inside = 0;
          run_and_check({label, " stalled"}, 64, 20.0, exp_slips, check_from, 1'b1);
          stall_pattern = 1'b0;
          check_early_symbols({label, " stalled"}, 64, 45.0);
          compare_with_free_run({label, " stalled"});

          // The stalls must have reached the input
          check(longest_wait >= 1000, $sformatf(
                "%s: longest output stall with data waiting %0d clocks", label, longest_wait));
          check(pulse_trains > 0, {label, ": no ready pulse train"});
          check(refused_in_stall > 0, {label, ": input never held during an output stall"});
          $display(
              "%s: longest stall %0d clocks, %0d pulse trains, %0d symbols inside at most, input held %0d clocks",
              label, longest_wait, pulse_trains, most_inside, refused_in_stall);
        end
      end
      "reset": begin
        // Reset in mid-burst, then a START in the first cycle after it
        generate_burst();
        fork
          drive_burst();
          repeat (300) drive_tick();
        join_any
        disable fork;
        rst_n = 1'b0;
        in_link.valid = 1'b0;
        in_link.desc_valid = 1'b0;
        repeat (3) drive_tick();
        burst_id++;
        rst_n = 1'b1;
        run_and_check("after reset", 64, 15.0, 0, 0);
      end
      default: begin
        valid_pct = 60;
        ready_pct = 60;
        doppler_rate = 2.0e-7;
        esn0_db = 14.0;
        run_and_check("track qpsk", 64, 20.0, 0, 0);
        check(end_seen_desc.res.locked == 1'b1, "track: locked");
        qpsk = 1'b0;
        valid_pct = 100;
        ready_pct = 100;
        in_count = 0;
        run_and_check("track bpsk", 64, 20.0, 0, 0);
        // With no gaps and no backpressure a symbol is taken every two clocks
        check(in_last - in_first <= 2 * (in_count - 1) + hdr_delay + 8, $sformatf(
              "throughput: %0d symbols over %0d clocks", in_count, in_last - in_first));
        $display("throughput: %0d symbols over %0d clocks", in_count, in_last - in_first);
      end
    endcase

    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED");
    $finish;
  end

endmodule
