// Two-antenna source at the input rate and the measurements of the combiner targets
package cmb_targets_pkg;
  import bdg_pkg::*;
  import bdg_tb_pkg::*;

  localparam real Pi = 3.141592653589793;

  // Root-raised-cosine pulse by table, t in input samples
  class cmb_pulse;
    localparam int Steps = 64;
    int  span;
    real sps;
    real table_values[];

    function new(real sps, real rolloff, int span_symbols);
      int size;
      this.sps = sps;
      span = int'($ceil(sps * span_symbols));
      size = 2 * span * Steps + 2;
      table_values = new[size];
      for (int n = 0; n < size; n++)
        table_values[n] = bdg_dsp::rrc((real'(n) / Steps - span) / sps, rolloff);
    endfunction

    function real at(real t);
      real position;
      int  index;
      real fraction;
      if (t <= -span || t >= span) return 0.0;
      position = (t + span) * Steps;
      index = int'($floor(position));
      fraction = position - index;
      return table_values[index] + fraction * (table_values[index+1] - table_values[index]);
    endfunction
  endclass

  // A run of symbols from input sample start on, with its own carrier offset and phase
  class cmb_burst;
    real start;
    real freq;
    real phase;
    real re[];
    real im[];
  endclass

  // One source seen by two antennas. B's copy is late by tau(b) input samples and turned by
  // theta(b) cycles, both functions of B's sample index b. Every figure is in input samples.
  class cmb_source;
    bdg_rng rng;
    cmb_pulse pulse;
    cmb_burst bursts[$];
    real sps;
    real amp_a;
    real amp_b;
    real sigma;
    real tau0;
    real tau_rate;
    real theta0;
    real fringe;
    real fringe_rate;
    int clipped;
    int rails;

    function new(bdg_rng rng, real sps, real rolloff);
      this.rng = rng;
      this.sps = sps;
      pulse = new(sps, rolloff, 8);
      sigma = 2000.0;
      amp_a = 0.0;
      amp_b = 0.0;
      tau0 = 0.0;
      tau_rate = 0.0;
      theta0 = 0.0;
      fringe = 0.0;
      fringe_rate = 0.0;
    endfunction

    // Symbol amplitude for Es/N0 in dB with unit-energy pulses at sps samples per symbol
    function real amplitude(real esn0_db);
      return $sqrt((10.0 ** (esn0_db / 10.0)) * 2.0 * sigma * sigma / sps);
    endfunction

    function real tau(real b);
      return tau0 + tau_rate * b;
    endfunction

    function real theta(real b);
      return theta0 + fringe * b + 0.5 * fringe_rate * b * b;
    endfunction

    function void add_random(real start, int symbols, bit qpsk, real freq, real phase);
      cmb_burst burst = new();
      burst.start = start;
      burst.freq = freq;
      burst.phase = phase;
      burst.re = new[symbols];
      burst.im = new[symbols];
      for (int k = 0; k < symbols; k++) begin
        burst.re[k] = rng.bit1() ? -1.0 : 1.0;
        burst.im[k] = qpsk ? (rng.bit1() ? -1.0 : 1.0) : 0.0;
        if (qpsk) begin
          burst.re[k] /= $sqrt(2.0);
          burst.im[k] /= $sqrt(2.0);
        end
      end
      bursts.push_back(burst);
    endfunction

    // Noiseless source at input time t. Bursts are kept in order of start, and a caller whose t
    // only grows passes its own cursor, below which no burst reaches t any more.
    function void clean(real t, output real re, output real im, ref int cursor);
      real angle;
      real part_re;
      real part_im;
      real value;
      int  first;
      int  last;
      re = 0.0;
      im = 0.0;
      while (cursor < bursts.size() &&
             bursts[cursor].start + sps * bursts[cursor].re.size() + pulse.span < t)
      cursor++;
      for (int n = cursor; n < bursts.size(); n++) begin
        if (bursts[n].start - pulse.span > t) break;
        first = int'($ceil((t - bursts[n].start - pulse.span) / sps));
        last  = int'($floor((t - bursts[n].start + pulse.span) / sps));
        if (first < 0) first = 0;
        if (last > bursts[n].re.size() - 1) last = bursts[n].re.size() - 1;
        if (first > last) continue;
        part_re = 0.0;
        part_im = 0.0;
        for (int k = first; k <= last; k++) begin
          value = pulse.at(t - bursts[n].start - sps * k);
          part_re += bursts[n].re[k] * value;
          part_im += bursts[n].im[k] * value;
        end
        angle = 2.0 * Pi * (bursts[n].freq * (t - bursts[n].start) + bursts[n].phase);
        re += part_re * $cos(angle) - part_im * $sin(angle);
        im += part_re * $sin(angle) + part_im * $cos(angle);
      end
    endfunction

    // Symbols of burst n with instants after t are dropped, so that it ends there
    function void cut(int n, real t);
      int keep;
      keep = int'($ceil((t - bursts[n].start) / sps));
      if (keep < 0) keep = 0;
      if (keep < bursts[n].re.size()) begin
        bursts[n].re = new[keep] (bursts[n].re);
        bursts[n].im = new[keep] (bursts[n].im);
      end
    endfunction

    function bit [15:0] rail(real value);
      int rounded;
      rails++;
      rounded = int'($floor(value + 0.5));
      if (rounded > 32767 || rounded < -32768) clipped++;
      if (rounded > 32767) rounded = 32767;
      if (rounded < -32768) rounded = -32768;
      return 16'(rounded);
    endfunction

    int cursor_a;
    int cursor_b;

    function bit [31:0] sample_a(longint index);
      real re;
      real im;
      clean(real'(index), re, im, cursor_a);
      return {rail(amp_a * im + sigma * rng.gauss()), rail(amp_a * re + sigma * rng.gauss())};
    endfunction

    function bit [31:0] sample_b(longint index);
      real re;
      real im;
      real angle;
      real turned_re;
      real turned_im;
      clean(real'(index) - tau(real'(index)), re, im, cursor_b);
      angle = 2.0 * Pi * theta(real'(index));
      turned_re = re * $cos(angle) - im * $sin(angle);
      turned_im = re * $sin(angle) + im * $cos(angle);
      return {
        rail(amp_b * turned_im + sigma * rng.gauss()), rail(amp_b * turned_re + sigma * rng.gauss())
      };
    endfunction
  endclass

  // Symbol-instant samples against the known symbols: one complex gain g fitted over the whole
  // record, SNR = |g|^2 over the mean residual power
  class cmb_snr;
    real sum_re;
    real sum_im;
    real power_y;
    real power_s;
    int count;
    real y_re[$];
    real y_im[$];
    real s_re[$];
    real s_im[$];

    function void add(real yr, real yi, real sr, real si);
      y_re.push_back(yr);
      y_im.push_back(yi);
      s_re.push_back(sr);
      s_im.push_back(si);
    endfunction

    function real snr(output real gain_re, output real gain_im);
      real cr = 0.0;
      real ci = 0.0;
      real ss = 0.0;
      real residual = 0.0;
      real er;
      real ei;
      foreach (y_re[n]) begin
        cr += y_re[n] * s_re[n] + y_im[n] * s_im[n];
        ci += y_im[n] * s_re[n] - y_re[n] * s_im[n];
        ss += s_re[n] * s_re[n] + s_im[n] * s_im[n];
      end
      gain_re = cr / ss;
      gain_im = ci / ss;
      foreach (y_re[n]) begin
        er = y_re[n] - (gain_re * s_re[n] - gain_im * s_im[n]);
        ei = y_im[n] - (gain_re * s_im[n] + gain_im * s_re[n]);
        residual += er * er + ei * ei;
      end
      return (gain_re * gain_re + gain_im * gain_im) * ss / residual;
    endfunction

    function int size();
      return y_re.size();
    endfunction
  endclass

  function automatic real to_db(real value);
    return 10.0 * $log10(value);
  endfunction

  // Phase in cycles folded into [-0.5, 0.5)
  function automatic real wrap(real cycles);
    return cycles - $floor(cycles + 0.5);
  endfunction

endpackage
