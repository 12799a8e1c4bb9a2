// Residual-carrier PM burst generator for the tracking loop harness
package loop_pm_gen_pkg;

  localparam real PI = 3.14159265358979;

  // Stand-in for the downconverter's output at 4 samples per chip: a
  // Blackman-windowed sinc of 1.6 cycles per chip cutoff, 4 chips either side,
  // and the table points per chip of the chip pulse through it
  localparam int PREFILTER_SPAN = 4;
  localparam real PREFILTER_CUTOFF = 1.6;
  localparam int PULSE_STEPS = 64;
  localparam int PULSE_SPAN = PREFILTER_SPAN + 1;
  localparam int PULSE_POINTS = 2 * PULSE_SPAN * PULSE_STEPS + 1;

  // Front end's PM compensation FIR at 4 samples per chip (half taps, value
  // / 2^16, sum of all 33 taps 262,144) and its halfband (value / 2^17)
  localparam int FIR_TAPS = 33;
  localparam int FIR_SUM = 262144;
  localparam int FIR_HALF[17] = '{
      -101,
      -161,
      283,
      603,
      -585,
      -1568,
      1006,
      3393,
      -1511,
      -6622,
      2036,
      12450,
      -2499,
      -25068,
      2818,
      82492,
      128212
  };
  localparam int HALFBAND_TAPS = 27;
  localparam int HALFBAND_HALF[14] = '{
      94,
      0,
      -393,
      0,
      1123,
      0,
      -2624,
      0,
      5558,
      0,
      -12047,
      0,
      41067,
      65536
  };

  // Output n of the halfband is centred on input sample 2n - CHAIN_DELAY
  localparam int CHAIN_DELAY = (FIR_TAPS - 1) / 2 + (HALFBAND_TAPS - 1) / 2 - 1;

  class pm_burst_gen;
    // Settings
    real amplitude = 100.0;
    real esn0_db = 0.0;
    real mod_index = 1.0;  // m, rad
    int sc_cycles = 8;  // N, subcarrier cycles per symbol
    real freq = 0.0;  // carrier, cycles per symbol at chip 0
    real doppler_rate = 0.0;  // cycles per symbol^2
    real phase0 = 0.0;  // carrier, cycles
    real rate_ppm = 0.0;
    real start_offset = 8.0;  // output samples to the centre of chip 0
    int preamble_len = 256;
    logic [23:0] pre_poly;
    logic [23:0] pre_seed;
    logic [63:0] unique_word;
    int codewords = 1;
    int payload_symbols = 1000;

    // State
    int chips_per_symbol;
    int total_symbols;
    int total_chips;
    real period;  // output samples per chip
    real sigma;
    real sym[];
    real pulse_table[PULSE_POINTS];
    real fir[FIR_TAPS];
    real halfband[HALFBAND_TAPS];
    real input_i[FIR_TAPS];
    real input_q[FIR_TAPS];
    real fir_i[HALFBAND_TAPS];
    real fir_q[HALFBAND_TAPS];
    int next_input;
    int next_sample;
    logic [23:0] lfsr;

    // Channel statistics over every sample
    real white_power = 0.0;
    int noise_count = 0;
    int clipped = 0;

    function real prefilter_response(real t);
      real span = real'(PREFILTER_SPAN);
      real sinc, window;
      if (t >= span || t <= -span) return 0.0;
      sinc = (t == 0.0) ? 1.0 :
          $sin(2.0 * PI * PREFILTER_CUTOFF * t) / (2.0 * PI * PREFILTER_CUTOFF * t);
      window = 0.42 + 0.5 * $cos(PI * t / span) + 0.08 * $cos(2.0 * PI * t / span);
      return 2.0 * PREFILTER_CUTOFF * sinc * window;
    endfunction

    function void start();
      int k;
      real area, step, sum;

      chips_per_symbol = 2 * sc_cycles;
      period = 2.0 / (1.0 + rate_ppm * 1.0e-6);
      total_symbols = preamble_len + 128 + codewords * (64 + payload_symbols);
      total_chips = total_symbols * chips_per_symbol;
      sym = new[total_symbols + 4];
      lfsr = pre_seed;
      for (k = 0; k < total_symbols + 4; k++) begin
        sym[k] = ($urandom() & 1) ? -1.0 : 1.0;
        if (k < preamble_len) begin
          sym[k] = lfsr[0] ? -1.0 : 1.0;
          lfsr   = (lfsr >> 1) ^ (lfsr[0] ? pre_poly : 24'd0);
        end else if (k >= preamble_len + 128 && k < total_symbols) begin
          int pos = (k - preamble_len - 128) % (64 + payload_symbols);
          if (pos < 64) sym[k] = unique_word[pos] ? -1.0 : 1.0;
        end
      end

      // Chip pulse through the stand-in filter, with unit gain at DC
      step = 1.0 / real'(PULSE_STEPS);
      area = 0.0;
      for (k = -PREFILTER_SPAN * PULSE_STEPS * 4; k <= PREFILTER_SPAN * PULSE_STEPS * 4; k++)
      area += prefilter_response(real'(k) * step / 4.0) * step / 4.0;
      for (k = 0; k < PULSE_POINTS; k++) begin
        real t = real'(k - PULSE_SPAN * PULSE_STEPS) * step;
        sum = 0.0;
        for (int j = 0; j < 32; j++) sum += prefilter_response(t - 0.5 + (real'(j) + 0.5) / 32.0);
        pulse_table[k] = sum / 32.0 / area;
      end

      // Front-end filters with unit gain at DC
      for (k = 0; k < FIR_TAPS; k++)
      fir[k] = real'(FIR_HALF[k<=16?k : FIR_TAPS-1-k]) / real'(FIR_SUM);
      sum = 0.0;
      for (k = 0; k < HALFBAND_TAPS; k++) begin
        halfband[k] = real'(HALFBAND_HALF[k<=13?k : HALFBAND_TAPS-1-k]);
        sum += halfband[k];
      end
      for (k = 0; k < HALFBAND_TAPS; k++) halfband[k] /= sum;
      foreach (input_i[k]) begin
        input_i[k] = 0.0;
        input_q[k] = 0.0;
      end
      foreach (fir_i[k]) begin
        fir_i[k] = 0.0;
        fir_q[k] = 0.0;
      end

      // Noise: white at 4 samples per chip ahead of the FIR
      // Its two-sided density per rail is sigma^2 / 4 in chip units, so
      // N0 = sigma^2 / 2 and a symbol of 2N chips at amplitude A has
      // Es/N0 = 4N A^2 / sigma^2.
      sigma = amplitude * $sqrt(2.0 * real'(chips_per_symbol) / (10.0 ** (esn0_db / 10.0)));
      next_input = 0;
      next_sample = 0;
    endfunction

    // Data arm value of chip c: the symbol's bit times the subcarrier
    function real chip_value(int c);
      if (c < 0 || c >= (total_symbols + 4) * chips_per_symbol) return 0.0;
      return sym[c/chips_per_symbol] * ((c % 2 == 0) ? 1.0 : -1.0);
    endfunction

    // Carrier phase in cycles at a time in chips
    function real carrier(real t);
      real ts = t / real'(chips_per_symbol);
      return phase0 + freq * ts + 0.5 * doppler_rate * ts * ts;
    endfunction

    function real pulse(real t);
      real position = (t + real'(PULSE_SPAN)) * real'(PULSE_STEPS);
      int  index = $rtoi($floor(position));
      real fraction = position - real'(index);
      if (index < 0 || index >= PULSE_POINTS - 1) return 0.0;
      return pulse_table[index] + fraction * (pulse_table[index+1] - pulse_table[index]);
    endfunction

    function int samples_total();
      return $rtoi(start_offset + (total_chips + 8) * period);
    endfunction

    // Sample j at 4 per chip into the FIR, then the FIR's output j
    function void input_step();
      real t = (real'(next_input + CHAIN_DELAY) - 2.0 * start_offset) / (2.0 * period);
      int  center = $rtoi($floor(t));
      real arm = 0.0;
      real ph, c, s, base_q, white_re, white_im, f_i, f_q;
      for (int k = center - PULSE_SPAN; k <= center + PULSE_SPAN + 1; k++)
      arm += chip_value(k) * pulse(t - real'(k));

      // exp(j m d s) = cos(m) + j sin(m) d s, then the carrier and noise
      base_q = $sin(mod_index) * arm;
      ph = 2.0 * PI * carrier(t);
      c = $cos(ph);
      s = $sin(ph);
      white_re = sigma * gauss();
      white_im = sigma * gauss();
      white_power += white_re * white_re + white_im * white_im;
      noise_count++;
      for (int k = FIR_TAPS - 1; k > 0; k--) begin
        input_i[k] = input_i[k-1];
        input_q[k] = input_q[k-1];
      end
      input_i[0] = amplitude * ($cos(mod_index) * c - base_q * s) + white_re;
      input_q[0] = amplitude * ($cos(mod_index) * s + base_q * c) + white_im;

      f_i = 0.0;
      f_q = 0.0;
      for (int k = 0; k < FIR_TAPS; k++) begin
        f_i += fir[k] * input_i[k];
        f_q += fir[k] * input_q[k];
      end
      for (int k = HALFBAND_TAPS - 1; k > 0; k--) begin
        fir_i[k] = fir_i[k-1];
        fir_q[k] = fir_q[k-1];
      end
      fir_i[0] = f_i;
      fir_q[0] = f_q;
      next_input++;
    endfunction

    // Next received sample at 2 per chip (12-bit rails): the halfband's
    // output n, taken after FIR output 2n + 1
    function void next(output int out_i, output int out_q);
      real g_i = 0.0;
      real g_q = 0.0;
      input_step();
      input_step();
      for (int k = 0; k < HALFBAND_TAPS; k++) begin
        g_i += halfband[k] * fir_i[k];
        g_q += halfband[k] * fir_q[k];
      end
      out_i = clip12(g_i);
      out_q = clip12(g_q);
      next_sample++;
    endfunction

    // Es/N0 delivered by the channel, from the white noise drawn
    function real channel_esn0_db();
      real n0 = white_power / (2.0 * real'(noise_count)) / 2.0;
      return 10.0 * $log10(real'(chips_per_symbol) * amplitude * amplitude / n0);
    endfunction

    // Es_f/N0 of the subcarrier's fundamental
    function real fundamental_esn0_db();
      return esn0_db + 10.0 * $log10(8.0 / (PI * PI) * $sin(mod_index) * $sin(mod_index));
    endfunction

    function int clip12(real value);
      int r = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
      if (r > 2047 || r < -2048) clipped++;
      if (r > 2047) r = 2047;
      if (r < -2048) r = -2048;
      return r;
    endfunction

    function real gauss();
      real u1 = ($urandom() + 1.0) / 4294967297.0;
      real u2 = $urandom() / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
    endfunction
  endclass

endpackage
