// Residual-carrier PM bursts and their generator

// A PM burst sends exp(j (theta(t) + m d(t) s(t))) with s a square-wave subcarrier of N cycles
// per symbol. The chain's symbol is the chip (a subcarrier half-cycle), so symbol_period holds
// the chip period and the air settings' symbol is a chip. esn0_centi_db sets Es/N0 of the whole
// signal per symbol, and the inherited esn0_db holds Es_f/N0, the fundamental's share that the
// demapper's estimate is checked against.
class bdg_pm_burst extends bdg_burst;

  rand int sc_cycles;
  rand int mod_milli_rad;

  int sc_min = 1;
  int sc_max = 16;
  int mod_min_milli_rad = 200;
  int mod_max_milli_rad = 1400;

  constraint c_sc {sc_cycles inside {[sc_min : sc_max]};}
  constraint c_mod {mod_milli_rad inside {[mod_min_milli_rad : mod_max_milli_rad]};}

  real es_total_db;
  real mod_index;
  int entry_profile = 1;

  // Chip slip: from on-air chip slip_chip on, the stream runs one chip early (slip_dir -1, a
  // chip dropped) or one chip late (slip_dir +1, the chip before it sent twice)
  int slip_chip = -1;
  int slip_dir = 0;

  function int chips_per_symbol();
    return 2 * sc_cycles;
  endfunction

  function int total_chips();
    return total_symbols() * chips_per_symbol() + ((slip_chip >= 0) ? slip_dir : 0);
  endfunction

  // Data arm value of on-air chip j: d (-1)^c of the logical chip c, 0 off the burst
  function real chip_value(int j);
    int c;
    c = j;
    if (slip_chip >= 0 && j >= slip_chip) c = j - slip_dir;
    if (j < 0 || j >= total_chips() || c < 0 || c >= total_symbols() * chips_per_symbol())
      return 0.0;
    return (c % 2 == 0) ? sym_re[c/chips_per_symbol()] : -sym_re[c/chips_per_symbol()];
  endfunction

  static function real fundamental_share_db(real m);
    real s;
    s = $sin(m);
    return 10.0 * $log10(8.0 / (bdg_dsp::pi() * bdg_dsp::pi()) * s * s);
  endfunction

  function string sprint_pm();
    return $sformatf(
        "PM burst %0d entry %0d modcod %0d N %0d m %.3f rad Es/N0 %.2f dB Es_f/N0 %.2f dB arrival %.1f clk (window %0d+%0d) freq %.3e rate %.3e cyc/clk%s",
        burst_id,
        entry,
        modcod_index,
        sc_cycles,
        mod_index,
        es_total_db,
        esn0_db,
        arrival_time,
        win_start,
        win_length,
        true_freq,
        true_rate,
        (slip_chip >= 0) ? $sformatf(
            " slip %0d at chip %0d", slip_dir, slip_chip
        ) : ""
    );
  endfunction

endclass

// Builds PM bursts. The chip transitions are band-limited to 0.45 of the input sample rate, as
// the downconverter's anti-alias filter would leave them; without that, sampling a square wave
// moves its edges only in whole input samples and the timing truth is lost.
class bdg_pm_burst_gen extends bdg_burst_gen;

  localparam int EdgeSpan = 12;
  localparam int EdgeSteps = 256;

  // Band-limited unit step against time in chips, from -EdgeSpan to +EdgeSpan
  real step_table[];
  real edge_bandwidth;

  function new(bdg_air_cfg air, longint unsigned seed);
    super.new(air, seed);
    edge_bandwidth = 0.0;
  endfunction

  // Sine integral, by its series below 4 and by the rational forms of f and g above
  static function real sine_integral(real x);
    real x2;
    real f;
    real g;
    real term;
    real sum;
    int  n;
    if (x < 0.0) return -sine_integral(-x);
    if (x < 4.0) begin
      sum  = 0.0;
      term = x;
      n    = 0;
      while (bdg_dsp::abs_real(
          term
      ) > 1e-17) begin
        sum += term / real'(2 * n + 1);
        n++;
        term *= -x * x / real'((2 * n) * (2 * n + 1));
      end
      return sum;
    end
    x2 = x * x;
    f = (x2 ** 4 + 38.027264 * x2 ** 3 + 265.187033 * x2 ** 2 + 335.677320 * x2 + 38.102495) /
        (x2 ** 4 + 40.021433 * x2 ** 3 + 322.624911 * x2 ** 2 + 570.236280 * x2 + 157.105423) / x;
    g = (x2 ** 4 + 42.242855 * x2 ** 3 + 302.757865 * x2 ** 2 + 352.018498 * x2 + 21.821899) /
        (x2 ** 4 + 48.196927 * x2 ** 3 + 482.485984 * x2 ** 2 + 1114.978885 * x2 + 449.690326) / x2;
    return bdg_dsp::pi() / 2.0 - f * $cos(x) - g * $sin(x);
  endfunction

  function void make_edge();
    real bandwidth;
    bandwidth = 0.45 * air.samples_per_symbol;
    if (bandwidth == edge_bandwidth && step_table.size() > 0) return;
    edge_bandwidth = bandwidth;
    step_table = new[2 * EdgeSpan * EdgeSteps + 1];
    foreach (step_table[i])
    step_table[i] = 0.5 +
        sine_integral(2.0 * bdg_dsp::pi() * bandwidth * real'(i - EdgeSpan * EdgeSteps) /
                      real'(EdgeSteps)) / bdg_dsp::pi();
  endfunction

  function real step_at(real x);
    real pos;
    int  i;
    pos = (x + real'(EdgeSpan)) * real'(EdgeSteps);
    if (pos <= 0.0) return 0.0;
    if (pos >= real'(step_table.size() - 1)) return 1.0;
    i = int'($floor(pos));
    return step_table[i] + (pos - real'(i)) * (step_table[i+1] - step_table[i]);
  endfunction

  // Bits as for PSK, then every field as BPSK symbols (a QPSK entry's bits go one per symbol,
  // because a PM burst is always BPSK), and the channel
  function void build_pm(bdg_pm_burst b);
    bit pre[];
    bit [31:0] header;
    int count;
    int total;
    real share;

    build(b);
    if (b.code.qpsk) begin
      total = air.preamble_len + HEADER_SYMBOLS +
          b.code.codewords * (UW_SYMBOLS + b.code.tx_bits());
      b.sym_re = new[total];
      b.sym_im = new[total];
      count = 0;
      bdg_lfsr::bits(32'(air.pre_poly), 32'(air.pre_seed), air.preamble_len, pre);
      foreach (pre[k]) put_bpsk(b, count, pre[k]);
      header = bdg_rm_header::encode(6'(b.modcod_index));
      for (int copy = 0; copy < 4; copy++)
      for (int i = 0; i < 32; i++) put_bpsk(b, count, header[i]);
      foreach (b.frames[cw]) begin
        for (int k = 0; k < UW_SYMBOLS; k++) put_bpsk(b, count, air.unique_word[k]);
        foreach (b.frames[cw].air[j]) put_bpsk(b, count, b.frames[cw].air[j]);
      end
      if (count != total)
        $fatal(1, "PM burst generator: %0d symbols built, %0d expected", count, total);
    end

    b.mod_index = real'(b.mod_milli_rad) / 1000.0;
    b.es_total_db = real'(b.esn0_centi_db) / 100.0;
    share = bdg_pm_burst::fundamental_share_db(b.mod_index);
    b.esn0_db = b.es_total_db + share;
    b.amplitude = $sqrt(
        $pow(
            10.0, b.es_total_db / 10.0
        ) * 2.0 * air.noise_rms * air.noise_rms /
            (air.samples_per_symbol * real'(b.chips_per_symbol()))
    );
    b.symbol_period = air.clocks_per_symbol() * (1.0 + real'(b.rate_error_ppm) * 1e-6);
  endfunction

  // Chip j spans [j - 1/2, j + 1/2) chips around arrival_time, so arrival_time is the centre
  // of the first preamble chip, where the fundamental of its data arm peaks
  function void waveform_pm(bdg_pm_burst b, real t0, real ts, longint first, int count,
                            ref real re[], ref real im[]);
    real t;
    real rel;
    real data;
    real gate;
    real elapsed;
    real phase;
    real carrier_amp;
    real data_amp;
    real ar;
    real ai;
    int  j0;
    int  chips;
    make_edge();
    chips = b.total_chips();
    carrier_amp = b.amplitude * $cos(b.mod_index);
    data_amp = b.amplitude * $sin(b.mod_index);
    re = new[count];
    im = new[count];
    for (int n = 0; n < count; n++) begin
      t = t0 + real'(first + n) * ts;
      rel = (t - b.arrival_time) / b.symbol_period;
      j0 = int'($floor(rel + 0.5));
      data = b.chip_value(j0 - EdgeSpan - 1);
      for (int j = j0 - EdgeSpan; j <= j0 + EdgeSpan; j++)
      data += (b.chip_value(j) - b.chip_value(j - 1)) * step_at(rel - (real'(j) - 0.5));
      gate = step_at(rel + 0.5) - step_at(rel - (real'(chips) - 0.5));
      ar = carrier_amp * gate;
      ai = data_amp * data;
      elapsed = t - real'(b.win_start);
      phase = 2.0 * bdg_dsp::pi() *
          (b.phase0 + b.true_freq * elapsed + 0.5 * b.true_rate * elapsed * elapsed);
      re[n] = ar * $cos(phase) - ai * $sin(phase);
      im[n] = ar * $sin(phase) + ai * $cos(phase);
    end
  endfunction

  function void extent_pm(bdg_pm_burst b, real t0, real ts, output longint first, output int count);
    real t_first;
    real t_last;
    t_first = b.arrival_time - real'(EdgeSpan + 1) * b.symbol_period;
    t_last  = b.arrival_time + real'(b.total_chips() + EdgeSpan + 1) * b.symbol_period;
    first   = longint'($ceil((t_first - t0) / ts));
    if (first < 0) first = 0;
    count = int'($floor((t_last - t0) / ts)) - int'(first) + 1;
  endfunction

  // Put a PM burst on the sample source, as bdg_iq_driver.add_burst does for PSK
  function void add_to(bdg_iq_driver iq, bdg_pm_burst b);
    longint first;
    int count;
    real re[];
    real im[];
    extent_pm(b, iq.t0, air.clocks_per_sample, first, count);
    if (first < iq.next_sample)
      $error(
          "PM burst %0d starts at sample %0d, already sent up to %0d",
          b.burst_id,
          first,
          iq.next_sample
      );
    waveform_pm(b, iq.t0, air.clocks_per_sample, first, count, re, im);
    iq.bursts.push_back(b);
    iq.span_first.push_back(first);
    iq.span_count.push_back(count);
    iq.span_re.push_back(re);
    iq.span_im.push_back(im);
  endfunction

endclass
