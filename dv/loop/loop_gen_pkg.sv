// Burst generator for the tracking loop harness
package loop_gen_pkg;

  localparam real PI = 3.14159265358979;

  class burst_gen;
    // Settings
    real         amplitude          = 1000.0;
    real         esn0_db            = 0.0;
    real         freq               = 0.0;  // cycles per symbol at symbol 0
    real         doppler_rate       = 0.0;  // cycles per symbol^2
    real         phase0             = 0.0;  // cycles
    real         rate_ppm           = 0.0;
    real         start_offset       = 8.0;  // samples to preamble symbol 0
    real         rolloff            = 0.35;
    bit          qpsk               = 1'b0;
    int          preamble_len       = 256;
    logic [23:0] pre_poly;
    logic [23:0] pre_seed;
    logic [63:0] unique_word;
    int          codewords          = 1;
    int          payload_symbols    = 1000;

    // State
    real         period;
    real         sigma;
    int          total_symbols;
    real         sym_i          [];
    real         sym_q          [];
    int          next_sample;
    logic [23:0] lfsr;

    function void start();
      real si, sq;
      int k;
      period = 2.0 / (1.0 + rate_ppm * 1.0e-6);
      sigma = amplitude / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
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

    function int samples_total();
      return $rtoi(start_offset + (total_symbols + 8) * period);
    endfunction

    // Next received sample (12-bit rails)
    function void next(output int out_i, output int out_q);
      real t = (next_sample - start_offset) / period;
      int  center = $rtoi(t);
      real v_i = 0.0;
      real v_q = 0.0;
      real g, ph, c, s;
      for (int k = center - 8; k <= center + 8; k++) begin
        if (k >= 0 && k < total_symbols + 16) begin
          g = pulse(t - k);
          v_i += sym_i[k] * g;
          v_q += sym_q[k] * g;
        end
      end
      ph = 2.0 * PI * carrier(t);
      c = $cos(ph);
      s = $sin(ph);
      out_i = clip12(amplitude * (v_i * c - v_q * s) + sigma * gauss());
      out_q = clip12(amplitude * (v_i * s + v_q * c) + sigma * gauss());
      next_sample++;
    endfunction

    function int clip12(real value);
      int r = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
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
