// Burst generator for the tracking loop harness
package loop_gen_pkg;

  localparam real PI = 3.14159265358979;

  // Noise filter span in symbols either side of the centre tap
  localparam int NOISE_SPAN = 8;
  localparam int NOISE_TAPS = 4 * NOISE_SPAN + 1;

  class burst_gen;
    // Settings
    real         amplitude                     = 500.0;
    real         esn0_db                       = 0.0;
    real         freq                          = 0.0;  // cycles per symbol at symbol 0
    real         doppler_rate                  = 0.0;  // cycles per symbol^2
    real         phase0                        = 0.0;  // cycles
    real         rate_ppm                      = 0.0;
    real         start_offset                  = 8.0;  // samples to preamble symbol 0
    real         rolloff                       = 0.35;
    bit          qpsk                          = 1'b0;
    int          preamble_len                  = 256;
    logic [23:0] pre_poly;
    logic [23:0] pre_seed;
    logic [63:0] unique_word;
    int          codewords                     = 1;
    int          payload_symbols               = 1000;

    // State
    real         period;
    real         sigma;
    int          total_symbols;
    real         sym_i           [];
    real         sym_q           [];
    int          next_sample;
    logic [23:0] lfsr;
    real         noise_taps      [NOISE_TAPS];
    real         white_i         [NOISE_TAPS];
    real         white_q         [NOISE_TAPS];
    int          white_next;

    // Channel statistics over every sample
    real         noise_power                   = 0.0;
    real         noise_symbol_lag              = 0.0;
    real         previous_i      [2         ];
    real         previous_q      [2         ];
    int          noise_count                   = 0;
    int          clipped                       = 0;

    function void start();
      real si, sq, energy;
      int k;
      period = 2.0 / (1.0 + rate_ppm * 1.0e-6);
      total_symbols = preamble_len + 128 + codewords * (64 + payload_symbols);
      sym_i = new[total_symbols + 16];
      sym_q = new[total_symbols + 16];
      lfsr = pre_seed;
      for (k = 0; k < total_symbols + 16; k++) begin
        si = ($urandom() & 1) ? -1.0 : 1.0;
        sq = 0.0;
        if (k < preamble_len) begin
          si   = lfsr[0] ? -1.0 : 1.0;
          lfsr = (lfsr >> 1) ^ (lfsr[0] ? pre_poly : 24'd0);
        end else if (k >= preamble_len + 128 && k < total_symbols) begin
          int pos = (k - preamble_len - 128) % (64 + payload_symbols);
          if (pos < 64) si = unique_word[pos] ? -1.0 : 1.0;
          else if (qpsk) begin
            si = si / $sqrt(2.0);
            sq = (($urandom() & 1) ? -1.0 : 1.0) / $sqrt(2.0);
          end
        end
        sym_i[k] = si;
        sym_q[k] = sq;
      end

      // Matched-filter noise
      // The receiver's front end applies the root-raised-cosine matched filter
      // before the replay, so white noise is passed through the same filter at
      // two samples per symbol, scaled to unit energy. Its variance per rail at
      // a symbol instant is then N0 / 2 with A^2 = Es, and noise one symbol
      // apart is uncorrelated.
      energy = 0.0;
      for (k = 0; k < NOISE_TAPS; k++) begin
        noise_taps[k] = root_raised_cosine(real'(k - 2 * NOISE_SPAN) / 2.0);
        energy += noise_taps[k] * noise_taps[k];
      end
      for (k = 0; k < NOISE_TAPS; k++) noise_taps[k] /= $sqrt(energy);
      sigma = amplitude / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
      for (k = 0; k < NOISE_TAPS; k++) begin
        white_i[k] = sigma * gauss();
        white_q[k] = sigma * gauss();
      end
      white_next  = 0;
      next_sample = 0;
    endfunction

    // Carrier phase in cycles at a time in symbols
    function real carrier(real t);
      return phase0 + freq * t + 0.5 * doppler_rate * t * t;
    endfunction

    function real pulse(real t);
      real x = 2.0 * rolloff * t;
      real sinc = (t == 0.0) ? 1.0 : $sin(PI * t) / (PI * t);
      if ((x > 0.999 && x < 1.001) || (x < -0.999 && x > -1.001)) return (PI / 4.0) * sinc;
      return sinc * $cos(PI * rolloff * t) / (1.0 - x * x);
    endfunction

    function real root_raised_cosine(real t);
      real b = rolloff;
      real x = 4.0 * b * t;
      if (t == 0.0) return 1.0 - b + 4.0 * b / PI;
      if ((x > 0.999 && x < 1.001) || (x < -0.999 && x > -1.001))
        return b / $sqrt(
            2.0
        ) * ((1.0 + 2.0 / PI) * $sin(
            PI / (4.0 * b)
        ) + (1.0 - 2.0 / PI) * $cos(
            PI / (4.0 * b)
        ));
      return ($sin(PI * t * (1.0 - b)) + x * $cos(PI * t * (1.0 + b))) / (PI * t * (1.0 - x * x));
    endfunction

    function int samples_total();
      return $rtoi(start_offset + (total_symbols + 8) * period);
    endfunction

    // Next received sample (12-bit rails)
    function void next(output int out_i, output int out_q);
      real t = (next_sample - start_offset) / period;
      int  center = $rtoi(t);
      real v_i = 0.0;
      real v_q = 0.0;
      real n_i = 0.0;
      real n_q = 0.0;
      real g, ph, c, s, r_i, r_q;
      for (int k = center - 8; k <= center + 8; k++) begin
        if (k >= 0 && k < total_symbols + 16) begin
          g = pulse(t - k);
          v_i += sym_i[k] * g;
          v_q += sym_q[k] * g;
        end
      end

      white_i[white_next] = sigma * gauss();
      white_q[white_next] = sigma * gauss();
      white_next = (white_next + 1) % NOISE_TAPS;
      for (int k = 0; k < NOISE_TAPS; k++) begin
        n_i += noise_taps[k] * white_i[(white_next+k)%NOISE_TAPS];
        n_q += noise_taps[k] * white_q[(white_next+k)%NOISE_TAPS];
      end
      noise_power += n_i * n_i + n_q * n_q;
      if (noise_count >= 2) noise_symbol_lag += n_i * previous_i[1] + n_q * previous_q[1];
      previous_i[1] = previous_i[0];
      previous_q[1] = previous_q[0];
      previous_i[0] = n_i;
      previous_q[0] = n_q;
      noise_count++;

      ph = 2.0 * PI * carrier(t);
      c = $cos(ph);
      s = $sin(ph);
      r_i = amplitude * (v_i * c - v_q * s) + n_i;
      r_q = amplitude * (v_i * s + v_q * c) + n_q;
      out_i = clip12(r_i);
      out_q = clip12(r_q);
      next_sample++;
    endfunction

    // Es/N0 delivered by the channel, from the noise measured on the samples
    function real channel_esn0_db();
      return 10.0 * $log10(amplitude * amplitude / (noise_power / real'(noise_count)));
    endfunction

    // Noise correlation one symbol apart, which the matched filter makes zero
    function real noise_symbol_correlation();
      return noise_symbol_lag / real'(noise_count - 2) / (noise_power / real'(noise_count));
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
