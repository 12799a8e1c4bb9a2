// Burst transaction, air settings and the burst generator

// Settings shared by every burst on the air, mirrored in registers
class bdg_air_cfg;

  bit [23:0] pre_poly = 24'h00B400;
  bit [23:0] pre_seed = 24'h00ACE1;
  bit [63:0] unique_word = 64'h1ACF_FC1D_5A39_C3E7;
  bit [31:0] derand_poly = 32'hA300_0000;
  bit [31:0] derand_seed = 32'h0000_7FFF;
  int preamble_len = 256;
  real rolloff = 0.35;

  // Input sample grid
  real samples_per_symbol = 4.0;
  real clocks_per_sample = 4.25;

  // Noise floor, standard deviation per rail in input LSBs
  real noise_rms = 1000.0;
  bit noise_on = 1;

  function real clocks_per_symbol();
    return samples_per_symbol * clocks_per_sample;
  endfunction

endclass

// Truth of one codeword
class bdg_frame_truth;
  int cw_index;
  bit payload[];
  bit block[];
  bit randomized[];
  bit air[];
endclass

class bdg_burst;

  // Randomized scalars; limits are knobs of the generator
  rand int unsigned code_pick;
  rand int esn0_centi_db;
  rand int residual_milli_bin;
  rand int rate_residual_ppm;
  rand int arrival_half_symbols;
  rand int arrival_frac_milli;
  rand int rate_error_ppm;
  rand int phase_milli_cycle;
  rand int doppler_hz;
  rand int doppler_rate_hz_s;

  int code_count = 1;
  int esn0_min_centi_db = 600;
  int esn0_max_centi_db = 600;
  int residual_max_milli_bin = 0;
  int arrival_max_half_symbols = 0;
  int rate_error_max_ppm = 0;
  int rate_residual_max_ppm = 0;
  int doppler_max_hz = 0;
  int doppler_rate_max_hz_s = 0;

  constraint c_code {code_pick < code_count;}
  constraint c_esn0 {esn0_centi_db inside {[esn0_min_centi_db : esn0_max_centi_db]};}
  constraint c_residual {
    residual_milli_bin inside {[-residual_max_milli_bin : residual_max_milli_bin]};
  }
  constraint c_arrival {
    arrival_half_symbols inside {[0 : arrival_max_half_symbols]};
    arrival_frac_milli inside {[0 : 999]};
  }
  constraint c_rate {
    rate_error_ppm inside {[-rate_error_max_ppm : rate_error_max_ppm]};
    rate_residual_ppm inside {[-rate_residual_max_ppm : rate_residual_max_ppm]};
  }
  constraint c_phase {phase_milli_cycle inside {[0 : 999]};}
  constraint c_doppler {
    doppler_hz inside {[-doppler_max_hz : doppler_max_hz]};
    doppler_rate_hz_s inside {[-doppler_rate_max_hz_s : doppler_rate_max_hz_s]};
  }

  // Identity
  int entry;
  int burst_id;
  int modcod_index;
  bdg_tb_code code;
  bit skip_expected;

  // Schedule entry
  longint unsigned win_start;
  longint unsigned win_length;

  // Channel in clock units: frequency in cycles per clock, rate in cycles per clock squared
  real predicted_freq;
  real predicted_rate;
  real true_freq;
  real true_rate;
  real phase0;
  real amplitude;
  real arrival_time;
  real symbol_period;
  real esn0_db;

  // Es/N0 of the sent samples over the second half of the preamble, set with the model's
  // prediction. It differs from esn0_db by the noise of those few symbols.
  real pre_esn0_db;

  // Symbols and frames
  real sym_re[];
  real sym_im[];
  bdg_frame_truth frames[$];

  function int total_symbols();
    return sym_re.size();
  endfunction

  // Residual carrier seen after the front-end NCO, cycles per symbol at time t
  function real residual_cycles_per_symbol(real t, real nominal_symbol_clocks);
    real elapsed;
    elapsed = t - real'(win_start);
    return ((true_freq - predicted_freq) + (true_rate - predicted_rate) * elapsed) *
        nominal_symbol_clocks;
  endfunction

  function string sprint();
    return $sformatf(
        "burst %0d entry %0d modcod %0d Es/N0 %.2f dB arrival %.1f clk (window %0d+%0d) freq %.3e rate %.3e cyc/clk",
        burst_id,
        entry,
        modcod_index,
        esn0_db,
        arrival_time,
        win_start,
        win_length,
        true_freq,
        true_rate
    );
  endfunction

endclass

// Builds the bits, symbols and channel of each burst
class bdg_burst_gen;

  bdg_air_cfg air;
  bdg_rng rng;
  bdg_tb_code codes[$];
  int code_index[$];
  real clock_hz = 425.0e6;

  function new(bdg_air_cfg air, longint unsigned seed);
    this.air = air;
    rng = new(seed);
  endfunction

  function void add_code(bdg_tb_code code, int modcod_index);
    codes.push_back(code);
    code_index.push_back(modcod_index);
  endfunction

  // Bits and symbols of the whole burst, from the randomized scalars of b
  function void build(bdg_burst b);
    bit pre[];
    bit [31:0] header;
    real amp;
    int count;
    int per;
    real rail;
    bdg_frame_truth frame;

    b.code = codes[b.code_pick];
    b.modcod_index = code_index[b.code_pick];
    b.esn0_db = real'(b.esn0_centi_db) / 100.0;

    per = air.preamble_len + HEADER_SYMBOLS + b.code.codewords * (UW_SYMBOLS + b.code.payload_symbols());
    b.sym_re = new[per];
    b.sym_im = new[per];
    count = 0;

    // Preamble and header
    bdg_lfsr::bits(32'(air.pre_poly), 32'(air.pre_seed), air.preamble_len, pre);
    foreach (pre[k]) put_bpsk(b, count, pre[k]);
    header = bdg_rm_header::encode(6'(b.modcod_index));
    for (int copy = 0; copy < 4; copy++) for (int i = 0; i < 32; i++) put_bpsk(b, count, header[i]);

    // Codewords
    b.frames.delete();
    rail = 1.0 / $sqrt(2.0);
    for (int cw = 0; cw < b.code.codewords; cw++) begin
      frame = new();
      frame.cw_index = cw;
      frame.payload = new[b.code.payload_bits()];
      foreach (frame.payload[n]) frame.payload[n] = rng.bit1();
      b.code.info_block(frame.payload, air.derand_poly, air.derand_seed, frame.block,
                        frame.randomized);
      b.code.encode_air(frame.randomized, frame.air);
      b.frames.push_back(frame);
      for (int k = 0; k < UW_SYMBOLS; k++) put_bpsk(b, count, air.unique_word[k]);
      if (b.code.qpsk)
        for (int j = 0; j < frame.air.size(); j += 2) begin
          b.sym_re[count] = frame.air[j] ? -rail : rail;
          b.sym_im[count] = frame.air[j+1] ? -rail : rail;
          count++;
        end
      else foreach (frame.air[j]) put_bpsk(b, count, frame.air[j]);
    end
    if (count != per) $fatal(1, "burst generator: %0d symbols built, %0d expected", count, per);

    // Channel
    amp = $sqrt($pow(10.0, b.esn0_db / 10.0) * 2.0 * air.noise_rms * air.noise_rms /
                air.samples_per_symbol);
    b.amplitude = amp;
    b.symbol_period = air.clocks_per_symbol() * (1.0 + real'(b.rate_error_ppm) * 1e-6);
    b.phase0 = real'(b.phase_milli_cycle) / 1000.0;
  endfunction

  function void put_bpsk(bdg_burst b, inout int count, input bit value);
    b.sym_re[count] = value ? -1.0 : 1.0;
    b.sym_im[count] = 0.0;
    count++;
  endfunction

  // Timing and Doppler of a burst inside its window. The predicted Doppler is what the
  // schedule entry carries; the true one adds a residual of a fraction of an acquisition bin.
  function void place(bdg_burst b, longint unsigned win_start, longint unsigned win_length,
                      real bin_cycles_per_symbol);
    real nominal;
    nominal = air.clocks_per_symbol();
    b.win_start = win_start;
    b.win_length = win_length;
    b.arrival_time = real'(win_start) +
        (real'(b.arrival_half_symbols) + real'(b.arrival_frac_milli) / 1000.0) * nominal / 2.0;
    b.predicted_freq = real'(b.doppler_hz) / clock_hz;
    b.predicted_rate = real'(b.doppler_rate_hz_s) / (clock_hz * clock_hz);
    b.true_freq = b.predicted_freq +
        real'(b.residual_milli_bin) / 1000.0 * bin_cycles_per_symbol / nominal;
    b.true_rate = b.predicted_rate * (1.0 + real'(b.rate_residual_ppm) * 1e-6);
  endfunction

  // Burst signal at the input sample instants t0 + n Ts, n from first to first + count - 1
  function void waveform(bdg_burst b, real t0, real ts, longint first, int count, ref real re[],
                         ref real im[]);
    real t;
    real rel;
    real pulse;
    real sum_re;
    real sum_im;
    real elapsed;
    real phase;
    int  k_low;
    int  k_high;
    int  span;
    span = 8;
    re   = new[count];
    im   = new[count];
    for (int n = 0; n < count; n++) begin
      t = t0 + real'(first + n) * ts;
      rel = (t - b.arrival_time) / b.symbol_period;
      k_low = int'($floor(rel)) - span;
      k_high = int'($floor(rel)) + span + 1;
      if (k_low < 0) k_low = 0;
      if (k_high > b.total_symbols() - 1) k_high = b.total_symbols() - 1;
      sum_re = 0.0;
      sum_im = 0.0;
      for (int k = k_low; k <= k_high; k++) begin
        pulse = bdg_dsp::rrc(rel - real'(k), air.rolloff);
        sum_re += b.sym_re[k] * pulse;
        sum_im += b.sym_im[k] * pulse;
      end
      elapsed = t - real'(b.win_start);
      phase = 2.0 * bdg_dsp::pi() *
          (b.phase0 + b.true_freq * elapsed + 0.5 * b.true_rate * elapsed * elapsed);
      re[n] = b.amplitude * (sum_re * $cos(phase) - sum_im * $sin(phase));
      im[n] = b.amplitude * (sum_re * $sin(phase) + sum_im * $cos(phase));
    end
  endfunction

  // First and last input samples a burst touches
  function void extent(bdg_burst b, real t0, real ts, output longint first, output int count);
    real t_first;
    real t_last;
    t_first = b.arrival_time - 9.0 * b.symbol_period;
    t_last  = b.arrival_time + (real'(b.total_symbols()) + 9.0) * b.symbol_period;
    first   = longint'($ceil((t_first - t0) / ts));
    if (first < 0) first = 0;
    count = int'($floor((t_last - t0) / ts)) - int'(first) + 1;
  endfunction

endclass
