// Synthetic capture windows: a raised-cosine preamble with offsets and noise, or the same
// passed through the front end's filters
`ifndef BDG_ACQ_GEN_SV
`define BDG_ACQ_GEN_SV

class bdg_acq_gen;

  localparam real Pi = 3.141592653589793;
  localparam int PulseSpan = 8;
  localparam real Rolloff = 0.35;
  localparam int FirTaps = 33;
  localparam int HalfbandTaps = 27;
  localparam int InputRate = 4;
  localparam int ShapedDelay = (FirTaps - 1) / 2 + (HalfbandTaps - 1) / 2;

  bdg_rng rng;

  // Burst placement, all in the window's own time
  bit present;
  real start;
  real freq;
  real phase;
  real amplitude;
  real noise_sigma;
  bit shaped;
  int preamble_len;
  int data_symbols;
  bit [23:0] poly;
  bit [23:0] seed;

  int window_i[];
  int window_q[];

  // Front-end filters at the FIR input rate, as loaded for R = 1 with the halfband on
  real fir[FirTaps];
  real halfband[HalfbandTaps];
  real response[FirTaps + HalfbandTaps - 1];

  function new(bdg_rng rng);
    this.rng = rng;
    present = 1;
    start = 0.0;
    freq = 0.0;
    phase = 0.0;
    amplitude = 400.0;
    noise_sigma = 0.0;
    data_symbols = 64;
    shaped = 0;
    design_filters();
  endfunction

  // Matched filter taps rounded to the register's 2^-16 step at unity DC gain, and the
  // specified halfband
  function void design_filters();
    real sum;
    int  half_taps[7];
    half_taps = '{94, -393, 1123, -2624, 5558, -12047, 41067};
    sum = 0.0;
    foreach (fir[i]) begin
      fir[i] = bdg_dsp::rrc(real'(i - (FirTaps - 1) / 2) / real'(InputRate), Rolloff);
      sum += fir[i];
    end
    foreach (fir[i]) fir[i] = $floor(fir[i] / sum * 65536.0 + 0.5) / 65536.0;
    foreach (halfband[i]) halfband[i] = 0.0;
    foreach (half_taps[j]) begin
      halfband[2*j] = real'(half_taps[j]) / 131072.0;
      halfband[HalfbandTaps-1-2*j] = halfband[2*j];
    end
    halfband[(HalfbandTaps-1)/2] = 0.5;
    foreach (response[m]) begin
      response[m] = 0.0;
      foreach (halfband[i])
      if (m - i >= 0 && m - i < FirTaps) response[m] += halfband[i] * fir[m-i];
    end
  endfunction

  // Transmit pulse energy of a unit symbol, summed at the input rate
  function real pulse_energy();
    real energy;
    energy = 0.0;
    for (int k = -PulseSpan * InputRate; k <= PulseSpan * InputRate; k++)
    energy += bdg_dsp::rrc(real'(k) / real'(InputRate), Rolloff) ** 2;
    return energy;
  endfunction

  // Symbol-instant output of a unit symbol through both filters, before the output scaling
  function real shaped_peak();
    real peak;
    peak = 0.0;
    foreach (response[m])
    peak += response[m] * bdg_dsp::rrc(real'(ShapedDelay - m) / real'(InputRate), Rolloff);
    return peak;
  endfunction

  function real response_energy(int lag);
    real energy;
    energy = 0.0;
    foreach (response[m]) if (m + lag < $size(response)) energy += response[m] * response[m+lag];
    return energy;
  endfunction

  // Output noise per rail, in LSB
  function real shaped_sigma();
    return noise_sigma * amplitude / shaped_peak() * $sqrt(response_energy(0));
  endfunction

  // Noise correlation of two output samples half a symbol apart
  function real shaped_correlation();
    return response_energy(2) / response_energy(0);
  endfunction

  // Symbol-instant SNR at the output against Es/N0 at the input, in dB
  function real shaped_loss_db();
    return 10.0 * $log10(shaped_peak() ** 2 / response_energy(0) / pulse_energy());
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
    if (shaped) begin
      make_shaped(length, symbols);
      return;
    end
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

  // Unit root-raised-cosine symbols and white noise at the front end's input, both through the
  // matched filter and the halfband, scaled so that a symbol instant holds the amplitude
  function void make_shaped(int length, const ref real symbols[]);
    real input_i[];
    real input_q[];
    real taps[InputRate][2*PulseSpan+1];
    real symbol_time;
    real fraction;
    real angle;
    real re;
    real im;
    real scale;
    int base;
    int total;
    int inputs;

    total   = symbols.size();
    inputs  = 2 * length + FirTaps + HalfbandTaps - 3;
    input_i = new[inputs];
    input_q = new[inputs];

    // Pulse values by input phase, because the start offset repeats every symbol
    for (int phase_index = 0; phase_index < InputRate; phase_index++) begin
      symbol_time = real'(phase_index - ShapedDelay) / real'(InputRate) - start / 2.0;
      fraction = symbol_time - $floor(symbol_time);
      for (int j = 0; j <= 2 * PulseSpan; j++)
      taps[phase_index][j] = bdg_dsp::rrc(fraction - real'(j - PulseSpan), Rolloff);
    end

    // Input sample u sits at window time (u - ShapedDelay) / 4 symbols, so that output n, which
    // the filters centre on input 2 n + ShapedDelay, lands on window time n / 2
    for (int u = 0; u < inputs; u++) begin
      re = 0.0;
      im = 0.0;
      if (present) begin
        symbol_time = real'(u - ShapedDelay) / real'(InputRate) - start / 2.0;
        base = int'($floor(symbol_time));
        for (int j = 0; j <= 2 * PulseSpan; j++)
        if (base + j - PulseSpan >= 0 && base + j - PulseSpan < total)
          re += symbols[base+j-PulseSpan] * taps[u%InputRate][j];
        angle = 2.0 * Pi * (freq * symbol_time) + phase;
        im = re * $sin(angle);
        re = re * $cos(angle);
      end
      input_i[u] = re + noise_sigma * rng.gauss();
      input_q[u] = im + noise_sigma * rng.gauss();
    end

    scale = amplitude / shaped_peak();
    for (int s = 0; s < length; s++) begin
      re = 0.0;
      im = 0.0;
      foreach (response[m]) begin
        re += response[m] * input_i[2*s+$size(response)-1-m];
        im += response[m] * input_q[2*s+$size(response)-1-m];
      end
      window_i[s] = clip12(scale * re);
      window_q[s] = clip12(scale * im);
    end
  endfunction

  // Noise per rail for an Es/N0 in dB: at the symbol instants, or at the front end's input
  // for unit symbols when shaped
  function void set_esn0(real esn0_db);
    if (shaped) noise_sigma = $sqrt(pulse_energy() / (2.0 * (10.0 ** (esn0_db / 10.0))));
    else noise_sigma = amplitude / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
  endfunction

endclass

`endif
