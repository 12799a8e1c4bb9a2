// Residual-carrier PM burst generator for the tracking loop harness
package loop_pm_gen_pkg;

  localparam real PI = 3.14159265358979;

  // Front-end filter: span in chips either side of the centre, cutoff in
  // cycles per chip, and table points per chip of the filtered chip pulse
  localparam int FILTER_SPAN = 8;
  localparam real FILTER_CUTOFF = 0.8;
  localparam int FILTER_TAPS = 4 * FILTER_SPAN + 1;
  localparam int PULSE_STEPS = 64;
  localparam int PULSE_SPAN = FILTER_SPAN + 1;
  localparam int PULSE_POINTS = 2 * PULSE_SPAN * PULSE_STEPS + 1;

  class pm_burst_gen;
    // Settings
    real amplitude = 125.0;
    real esn0_db = 0.0;
    real mod_index = 1.0;  // m, rad
    int sc_cycles = 8;  // N, subcarrier cycles per symbol
    real freq = 0.0;  // carrier, cycles per symbol at chip 0
    real doppler_rate = 0.0;  // cycles per symbol^2
    real phase0 = 0.0;  // carrier, cycles
    real rate_ppm = 0.0;
    real start_offset = 8.0;  // samples to the centre of chip 0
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
    real period;  // samples per chip
    real sigma;
    real sym[];
    real pulse_table[PULSE_POINTS];
    real noise_taps[FILTER_TAPS];
    real white_i[FILTER_TAPS];
    real white_q[FILTER_TAPS];
    int white_next;
    int next_sample;
    logic [23:0] lfsr;

    // Channel statistics over every sample
    real white_power = 0.0;
    int noise_count = 0;
    int clipped = 0;

    // Blackman-windowed sinc, the impulse response of the front end's PM filter
    function real filter_response(real t);
      real span = real'(FILTER_SPAN);
      real sinc, window;
      if (t >= span || t <= -span) return 0.0;
      sinc = (t == 0.0) ? 1.0 : $sin(2.0 * PI * FILTER_CUTOFF * t) / (2.0 * PI * FILTER_CUTOFF * t);
      window = 0.42 + 0.5 * $cos(PI * t / span) + 0.08 * $cos(2.0 * PI * t / span);
      return 2.0 * FILTER_CUTOFF * sinc * window;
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

      // Chip pulse through the filter
      // The integral of the filter over one chip, normalized so that the
      // pulses of every chip add up to exactly one and the residual carrier
      // passes with unit gain.
      step = 1.0 / real'(PULSE_STEPS);
      area = 0.0;
      for (k = -FILTER_SPAN * PULSE_STEPS * 4; k <= FILTER_SPAN * PULSE_STEPS * 4; k++)
      area += filter_response(real'(k) * step / 4.0) * step / 4.0;
      for (k = 0; k < PULSE_POINTS; k++) begin
        real t = real'(k - PULSE_SPAN * PULSE_STEPS) * step;
        sum = 0.0;
        for (int j = 0; j < 32; j++) sum += filter_response(t - 0.5 + (real'(j) + 0.5) / 32.0);
        pulse_table[k] = sum / 32.0 / area;
      end

      // Noise: white at two samples per chip through the same filter
      // N0 is the white noise's variance per rail in chip units, so a symbol
      // of 2N chips at amplitude A has Es/N0 = 2N A^2 / sigma^2.
      sum = 0.0;
      for (k = 0; k < FILTER_TAPS; k++) begin
        noise_taps[k] = filter_response(real'(k - 2 * FILTER_SPAN) / 2.0);
        sum += noise_taps[k];
      end
      for (k = 0; k < FILTER_TAPS; k++) noise_taps[k] /= sum;
      sigma = amplitude * $sqrt(real'(chips_per_symbol) / (10.0 ** (esn0_db / 10.0)));
      for (k = 0; k < FILTER_TAPS; k++) begin
        white_i[k] = sigma * gauss();
        white_q[k] = sigma * gauss();
      end
      white_next  = 0;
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

    // Next received sample (12-bit rails)
    function void next(output int out_i, output int out_q);
      real t = (next_sample - start_offset) / period;
      int  center = $rtoi($floor(t));
      real arm = 0.0;
      real n_i = 0.0;
      real n_q = 0.0;
      real ph, c, s, r_i, r_q, base_i, base_q;
      for (int k = center - PULSE_SPAN; k <= center + PULSE_SPAN + 1; k++)
      arm += chip_value(k) * pulse(t - real'(k));

      white_i[white_next] = sigma * gauss();
      white_q[white_next] = sigma * gauss();
      white_power += white_i[white_next] * white_i[white_next]
          + white_q[white_next] * white_q[white_next];
      white_next = (white_next + 1) % FILTER_TAPS;
      for (int k = 0; k < FILTER_TAPS; k++) begin
        n_i += noise_taps[k] * white_i[(white_next+k)%FILTER_TAPS];
        n_q += noise_taps[k] * white_q[(white_next+k)%FILTER_TAPS];
      end
      noise_count++;

      // exp(j m d s) = cos(m) + j sin(m) d s, then the carrier
      base_i = $cos(mod_index);
      base_q = $sin(mod_index) * arm;
      ph = 2.0 * PI * carrier(t);
      c = $cos(ph);
      s = $sin(ph);
      r_i = amplitude * (base_i * c - base_q * s) + n_i;
      r_q = amplitude * (base_i * s + base_q * c) + n_q;
      out_i = clip12(r_i);
      out_q = clip12(r_q);
      next_sample++;
    endfunction

    // Es/N0 delivered by the channel, from the white noise drawn
    function real channel_esn0_db();
      real n0 = white_power / (2.0 * real'(noise_count));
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
