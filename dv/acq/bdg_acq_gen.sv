// Synthetic capture windows: a raised-cosine preamble with offsets and white noise
`ifndef BDG_ACQ_GEN_SV
`define BDG_ACQ_GEN_SV

class bdg_acq_gen;

  localparam real Pi = 3.141592653589793;
  localparam int PulseSpan = 8;
  localparam real Rolloff = 0.35;

  bdg_rng rng;

  // Burst placement, all in the window's own time
  bit present;
  real start;
  real freq;
  real phase;
  real amplitude;
  real noise_sigma;
  int preamble_len;
  int data_symbols;
  bit [23:0] poly;
  bit [23:0] seed;

  int window_i[];
  int window_q[];

  function new(bdg_rng rng);
    this.rng = rng;
    present = 1;
    start = 0.0;
    freq = 0.0;
    phase = 0.0;
    amplitude = 400.0;
    noise_sigma = 0.0;
    data_symbols = 64;
  endfunction

  // Raised-cosine pulse, t in symbols
  static function real pulse(real t);
    real denominator;
    if (t < 1e-9 && t > -1e-9) return 1.0;
    denominator = 1.0 - (2.0 * Rolloff * t) ** 2;
    if (denominator < 1e-6 && denominator > -1e-6)
      return Rolloff / 2.0 * $sin(Pi / (2.0 * Rolloff));
    return $sin(Pi * t) / (Pi * t) * $cos(Pi * Rolloff * t) / denominator;
  endfunction

  static function int clip12(real value);
    int rounded;
    rounded = int'($floor(value + 0.5));
    if (rounded > 2047) return 2047;
    if (rounded < -2048) return -2048;
    return rounded;
  endfunction

  // Window of length samples at 2 samples per symbol; the preamble's symbol 0 sits at sample start
  function void make(int length);
    bit state_bits[];
    bit [23:0] state;
    real symbols[];
    real re;
    real im;
    real t;
    real angle;
    int total;
    int first;
    int last;

    total   = preamble_len + data_symbols;
    symbols = new[total];
    state   = seed;
    for (int n = 0; n < total; n++)
    if (n < preamble_len) begin
      symbols[n] = state[0] ? -1.0 : 1.0;
      state = (state >> 1) ^ (state[0] ? poly : 24'h0);
    end else begin
      symbols[n] = rng.bit1() ? -1.0 : 1.0;
    end

    window_i = new[length];
    window_q = new[length];
    for (int s = 0; s < length; s++) begin
      re = 0.0;
      im = 0.0;
      if (present) begin
        t = (real'(s) - start) / 2.0;
        first = int'($floor(t)) - PulseSpan;
        last = int'($floor(t)) + PulseSpan;
        if (first < 0) first = 0;
        if (last > total - 1) last = total - 1;
        for (int n = first; n <= last; n++) re += symbols[n] * pulse(t - real'(n));
        angle = 2.0 * Pi * (freq * t) + phase;
        im = amplitude * re * $sin(angle);
        re = amplitude * re * $cos(angle);
      end
      window_i[s] = clip12(re + noise_sigma * rng.gauss());
      window_q[s] = clip12(im + noise_sigma * rng.gauss());
    end
  endfunction

  // Noise per rail for an Es/N0 in dB at the symbol instants
  function void set_esn0(real esn0_db);
    noise_sigma = amplitude / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
  endfunction

endclass

`endif
