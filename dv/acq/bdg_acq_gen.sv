// Synthetic capture windows: a raised-cosine preamble with offsets and noise, the same passed
// through the front end's filters, or a PM burst of chips through the front end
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

  // PM burst: N subcarrier cycles per symbol and index m; start and freq count chips
  bit pm;
  int sc_cycles;
  real pm_index;
  localparam int ChipSpan = 12;
  real pm_fir[FirTaps];
  real pm_response[FirTaps + HalfbandTaps - 1];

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
    pm = 0;
    sc_cycles = 1;
    pm_index = 1.2;
    design_filters();
    design_pm_filter();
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

    if (pm) begin
      make_pm(length);
      return;
    end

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

  // PM taps of the front end's specification (Compensation FIR, Taps for PM bursts) at R = 1,
  // divided by their DC gain of 4 so that the output level is set by amplitude alone
  function void design_pm_filter();
    int half_taps[(FirTaps+1)/2];
    half_taps = '{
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
    foreach (half_taps[i]) begin
      pm_fir[i] = real'(half_taps[i]) / 262144.0;
      pm_fir[FirTaps-1-i] = pm_fir[i];
    end
    foreach (pm_response[m]) begin
      pm_response[m] = 0.0;
      foreach (halfband[i])
      if (m - i >= 0 && m - i < FirTaps) pm_response[m] += halfband[i] * pm_fir[m-i];
    end
  endfunction

  // Gain of the PM FIR and halfband at f cycles per input sample
  function real pm_gain(real f);
    real re;
    real im;
    re = 0.0;
    im = 0.0;
    foreach (pm_response[m]) begin
      re += pm_response[m] * $cos(2.0 * Pi * f * real'(m));
      im -= pm_response[m] * $sin(2.0 * Pi * f * real'(m));
    end
    return $sqrt(re * re + im * im);
  endfunction

  // Sine integral: power series up to 4, and the rational approximations of the auxiliary
  // functions (Abramowitz and Stegun 5.2.38 and 5.2.39, error under 5e-7) beyond
  static function real sine_integral(real x);
    real sign;
    real sum;
    real term;
    real x2;
    real f;
    real g;
    sign = (x < 0.0) ? -1.0 : 1.0;
    x = x * sign;
    x2 = x * x;
    if (x < 4.0) begin
      sum  = 0.0;
      term = x;
      for (int k = 0; k < 30; k++) begin
        sum += term / real'(2 * k + 1);
        term = -term * x2 / real'((2 * k + 2) * (2 * k + 3));
      end
      return sign * sum;
    end
    f = (x2 ** 4 + 38.027264 * x2 ** 3 + 265.187033 * x2 ** 2 + 335.677320 * x2 + 38.102495) /
        (x2 ** 4 + 40.021433 * x2 ** 3 + 322.624911 * x2 ** 2 + 570.236280 * x2 + 157.105423) / x;
    g = (x2 ** 4 + 42.242855 * x2 ** 3 + 302.757865 * x2 ** 2 + 352.018498 * x2 + 21.821899) /
        (x2 ** 4 + 48.196927 * x2 ** 3 + 482.485984 * x2 ** 2 + 1114.978885 * x2 + 449.690326) / x2;
    return sign * (Pi / 2.0 - f * $cos(x) - g * $sin(x));
  endfunction

  // Rectangular chip centred on 0, band-limited to the input's Nyquist rate (2 cycles per chip)
  static function real chip_pulse(real t);
    return (sine_integral(4.0 * Pi * (t + 0.5)) - sine_integral(4.0 * Pi * (t - 0.5))) / Pi;
  endfunction

  function int pm_chips();
    return 2 * sc_cycles * (preamble_len + data_symbols);
  endfunction

  // Preamble and data chips: chip c of a symbol with bit value d is d (-1)^c
  function void pm_chip_values(ref real chips[]);
    bit [23:0] state;
    real symbol;
    chips = new[pm_chips()];
    state = seed;
    for (int n = 0; n < preamble_len + data_symbols; n++) begin
      if (n < preamble_len) begin
        symbol = state[0] ? -1.0 : 1.0;
        state  = (state >> 1) ^ (state[0] ? poly : 24'h0);
      end else begin
        symbol = rng.bit1() ? -1.0 : 1.0;
      end
      for (int c = 0; c < 2 * sc_cycles; c++)
      chips[2*sc_cycles*n+c] = (c % 2 == 1) ? -symbol : symbol;
    end
  endfunction

  // PM window at 2 samples per chip; chip 0 of the preamble is centred on sample start. The
  // burst is built at the FIR's input rate, 4 samples per chip, as a unit envelope
  // exp(j (2 pi freq t + phase)) (cos m + j sin m D(t)) with D the band-limited chip stream,
  // and the carrier arm gated by the burst's own band-limited extent. White noise of
  // noise_sigma per rail is added there, and the FIR and the halfband give the output, scaled
  // by amplitude.
  function void make_pm(int length);
    real chips[];
    real input_i[];
    real input_q[];
    real taps[InputRate][2*ChipSpan+1];
    real chip_time;
    real fraction;
    real data;
    real carrier;
    real angle;
    real re;
    real im;
    int base;
    int index;
    int total;
    int inputs;

    pm_chip_values(chips);
    total = chips.size();
    inputs = 2 * length + FirTaps + HalfbandTaps - 3;
    input_i = new[inputs];
    input_q = new[inputs];
    window_i = new[length];
    window_q = new[length];

    // Pulse values by input phase, because the start offset repeats every chip
    for (int phase_index = 0; phase_index < InputRate; phase_index++) begin
      chip_time = real'(phase_index - ShapedDelay) / real'(InputRate) - start / 2.0;
      fraction  = chip_time - $floor(chip_time);
      for (int j = 0; j <= 2 * ChipSpan; j++)
      taps[phase_index][j] = chip_pulse(fraction - real'(j - ChipSpan));
    end

    for (int u = 0; u < inputs; u++) begin
      re = 0.0;
      im = 0.0;
      if (present) begin
        chip_time = real'(u - ShapedDelay) / real'(InputRate) - start / 2.0;
        base = int'($floor(chip_time));
        data = 0.0;
        carrier = 0.0;
        for (int j = 0; j <= 2 * ChipSpan; j++) begin
          index = base + j - ChipSpan;
          if (index >= 0 && index < total) begin
            data += chips[index] * taps[u%InputRate][j];
            carrier += taps[u%InputRate][j];
          end
        end
        carrier = carrier * $cos(pm_index);
        data = data * $sin(pm_index);
        angle = 2.0 * Pi * freq * chip_time + phase;
        re = carrier * $cos(angle) - data * $sin(angle);
        im = carrier * $sin(angle) + data * $cos(angle);
      end
      input_i[u] = re + noise_sigma * rng.gauss();
      input_q[u] = im + noise_sigma * rng.gauss();
    end

    for (int s = 0; s < length; s++) begin
      re = 0.0;
      im = 0.0;
      foreach (pm_response[m]) begin
        re += pm_response[m] * input_i[2*s+$size(pm_response)-1-m];
        im += pm_response[m] * input_q[2*s+$size(pm_response)-1-m];
      end
      window_i[s] = clip12(amplitude * re);
      window_q[s] = clip12(amplitude * im);
    end
  endfunction

  // Es/N0 over the whole burst power, from Es_f/N0 = (8 / pi^2) sin^2(m) Es/N0
  function real pm_esn0_db(real esf_n0_db);
    return esf_n0_db - 10.0 * $log10(8.0 / (Pi * Pi) * $sin(pm_index) ** 2);
  endfunction

  // Input noise for an Es_f/N0 in dB: a symbol holds 8 N unit input samples
  function void set_pm_esf_n0(real esf_n0_db);
    noise_sigma = $sqrt(8.0 * real'(sc_cycles) / (2.0 * (10.0 ** (pm_esn0_db(esf_n0_db) / 10.0))));
  endfunction

  // Output noise per rail, in LSB
  function real pm_sigma();
    real energy;
    energy = 0.0;
    foreach (pm_response[m]) energy += pm_response[m] ** 2;
    return noise_sigma * amplitude * $sqrt(energy);
  endfunction

  // Data arm at an on-time sample of an alternating chip run, in LSB: the fundamental's peak
  function real pm_chip_peak();
    return amplitude * $sin(pm_index) * 4.0 / Pi * pm_gain(0.125);
  endfunction

  // Noise per rail for an Es/N0 in dB: at the symbol instants, or at the front end's input
  // for unit symbols when shaped
  function void set_esn0(real esn0_db);
    if (shaped) noise_sigma = $sqrt(pulse_energy() / (2.0 * (10.0 ** (esn0_db / 10.0))));
    else noise_sigma = amplitude / $sqrt(2.0 * (10.0 ** (esn0_db / 10.0)));
  endfunction

endclass

`endif
