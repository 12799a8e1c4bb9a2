// Combiner testbench: two-antenna source and fixed-point functions
package bdg_cmb_tb_pkg;
  import bdg_pkg::*;

  `include "bdg_tb_util.svh"
  `include "bdg_tb_timing_loop.svh"
  `include "bdg_tb_cmb_model.svh"

  localparam real TWO_PI = 6.283185307179586;

  function automatic int sat(longint value, int bits);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) return int'(high);
    if (value < low) return int'(low);
    return int'(value);
  endfunction

  function automatic logic [31:0] pack_iq(int i, int q);
    return {16'(q), 16'(i)};
  endfunction

  function automatic int rail_i(logic [31:0] word);
    return int'($signed(word[15:0]));
  endfunction

  function automatic int rail_q(logic [31:0] word);
    return int'($signed(word[31:16]));
  endfunction

  // One burst seen by two antennas: a sum of tones common to both, B late by
  // tau input samples and turned by a phase, each with its own noise
  class cmb_source;
    bdg_rng rng;
    int tones;
    real freq[8];
    real amp[8];
    real phase[8];
    real noise_a;
    real noise_b;
    real gain_b;
    longint unsigned noise_seed;
    bit random_data;

    static function real wrap(real cycles);
      return cycles - $floor(cycles + 0.5);
    endfunction

    function new(bdg_rng rng);
      this.rng = rng;
      random_data = 1;
      gain_b = 1.0;
      noise_seed = rng.next();
      tones = 0;
    endfunction

    // Band-limited signal within plus or minus band cycles per input sample, one tone in
    // each of count equal slices of the band, so every draw has about the same bandwidth
    function void set_tones(int count, real band, real level);
      random_data = 0;
      tones = count;
      for (int k = 0; k < count; k++) begin
        freq[k]  = -band + 2.0 * band * (real'(k) + rng.uniform()) / real'(count);
        amp[k]   = level / $sqrt(real'(count)) * rng.uniform_range(0.7, 1.3);
        phase[k] = rng.uniform();
      end
    endfunction

    function void signal(real t, output real re, output real im);
      re = 0.0;
      im = 0.0;
      for (int k = 0; k < tones; k++) begin
        real angle = TWO_PI * (freq[k] * t + phase[k]);
        re += amp[k] * $cos(angle);
        im += amp[k] * $sin(angle);
      end
    endfunction

    function logic [31:0] random_word(longint unsigned instant, int port);
      longint unsigned z = instant * 64'h9E37_79B9_7F4A_7C15 + noise_seed + 64'(port) * 64'h1234_5678;
      z = (z ^ (z >> 29)) * 64'hBF58_476D_1CE4_E5B9;
      z = z ^ (z >> 32);
      return z[31:0];
    endfunction

    function logic [31:0] sample_a(longint instant);
      real re;
      real im;
      if (random_data) return random_word(instant, 0);
      signal(real'(instant), re, im);
      re += noise_a * bdg_rng::gauss_at(noise_seed, instant, 0);
      im += noise_a * bdg_rng::gauss_at(noise_seed, instant, 1);
      return pack_iq(
          sat(longint'($rtoi($floor(re + 0.5))), 16), sat(longint'($rtoi($floor(im + 0.5))), 16)
      );
    endfunction

    // B at instant n holds s(n - tau) turned by +turn cycles
    function logic [31:0] sample_b(longint instant, real tau, real turn);
      real re;
      real im;
      real out_re;
      real out_im;
      if (random_data) return random_word(instant, 1);
      signal(real'(instant) - tau, re, im);
      out_re = gain_b * (re * $cos(TWO_PI * turn) - im * $sin(TWO_PI * turn));
      out_im = gain_b * (re * $sin(TWO_PI * turn) + im * $cos(TWO_PI * turn));
      out_re += noise_b * bdg_rng::gauss_at(noise_seed + 1, instant, 0);
      out_im += noise_b * bdg_rng::gauss_at(noise_seed + 1, instant, 1);
      return pack_iq(
          sat(
              longint'($rtoi($floor(out_re + 0.5))), 16
          ),
          sat(
              longint'($rtoi($floor(out_im + 0.5))), 16)
      );
    endfunction
  endclass

  `include "bdg_cmb_in_ref.svh"
  `include "bdg_cmb_block_ref.svh"

endpackage
