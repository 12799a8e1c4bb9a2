// Random source, bit-exact burst primitives and small DSP helpers

// Deterministic generator, so both simulators see the same stimulus for a seed
class bdg_rng;

  longint unsigned state;
  bit have_spare;
  real spare;

  function new(longint unsigned seed = 1);
    reseed(seed);
  endfunction

  function void reseed(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    have_spare = 0;
    void'(next());
  endfunction

  // splitmix64
  function longint unsigned next();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function bit bit1();
    return next() >> 63;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + int'((next() >> 16) % longint'(high - low + 1));
  endfunction

  // Uniform in [0, 1)
  function real uniform();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  function real uniform_range(real low, real high);
    return low + (high - low) * uniform();
  endfunction

  // Counter-based normal value: the same for a seed and index in any order of calls
  static function real gauss_at(longint unsigned seed, longint unsigned index, int rail);
    longint unsigned z;
    real u1;
    real u2;
    z  = seed * 64'hD6E8_FEB8_6659_FD93 + index * 64'h9E37_79B9_7F4A_7C15 + 64'(rail + 1);
    z  = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z  = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z  = z ^ (z >> 31);
    u1 = (real'(z >> 40) + 0.5) / 16777216.0;
    u2 = real'(z[23:0]) / 16777216.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
  endfunction

  // Standard normal by Box-Muller
  function real gauss();
    real u1;
    real u2;
    real radius;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    do u1 = uniform(); while (u1 <= 0.0);
    u2 = uniform();
    radius = $sqrt(-2.0 * $ln(u1));
    spare = radius * $sin(2.0 * 3.141592653589793 * u2);
    have_spare = 1;
    return radius * $cos(2.0 * 3.141592653589793 * u2);
  endfunction

endclass

// Galois LFSR of the burst format: output s[0], then s = (s >> 1) ^ (s[0] ? p : 0)
class bdg_lfsr;

  static function void bits(bit [31:0] poly, bit [31:0] seed, int count, ref bit out[]);
    bit [31:0] state;
    state = seed;
    out   = new[count];
    for (int k = 0; k < count; k++) begin
      out[k] = state[0];
      state  = (state >> 1) ^ (state[0] ? poly : 32'h0);
    end
  endfunction

endclass

// CRC-32 as zlib computes it, over bytes formed LSB first from bits
class bdg_crc32;

  static function bit [31:0] update(bit [31:0] crc, bit [7:0] data);
    crc = crc ^ {24'h0, data};
    for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    return crc;
  endfunction

  static function bit [31:0] of_bytes(byte unsigned data[]);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[n]) crc = update(crc, data[n]);
    return ~crc;
  endfunction

  // CRC of bits 0..count-1, count a multiple of 8
  static function bit [31:0] of_bits(bit data[], int count);
    bit [31:0] crc;
    bit [ 7:0] value;
    crc = 32'hFFFF_FFFF;
    for (int n = 0; n < count / 8; n++) begin
      for (int b = 0; b < 8; b++) value[b] = data[8*n+b];
      crc = update(crc, value);
    end
    return ~crc;
  endfunction

endclass

// First-order Reed-Muller (32,6) header code
class bdg_rm_header;

  static function bit parity5(bit [4:0] value);
    return ^value;
  endfunction

  static function bit [31:0] encode(bit [5:0] index);
    bit [31:0] word;
    for (int i = 0; i < 32; i++) word[i] = index[0] ^ parity5(index[5:1] & 5'(i));
    return word;
  endfunction

  // Soft symbols of the four copies summed, positive for bit 0; lowest index wins a tie
  static function bit [5:0] decode(real value[32], output real best_metric);
    real metric;
    real best;
    int  best_a;
    bit  negative;
    best = -1.0;
    best_a = 0;
    negative = 0;
    for (int a = 0; a < 32; a++) begin
      metric = 0.0;
      for (int i = 0; i < 32; i++) metric += parity5(5'(a) & 5'(i)) ? -value[i] : value[i];
      if ((metric < 0.0 ? -metric : metric) > best) begin
        best = metric < 0.0 ? -metric : metric;
        best_a = a;
        negative = (metric < 0.0);
      end
    end
    best_metric = best;
    return {5'(best_a), negative};
  endfunction

  // Integer form for hard-coded or quantized inputs
  static function bit [5:0] decode_int(int value[32]);
    int metric;
    int best;
    int best_a;
    bit negative;
    best = -1;
    best_a = 0;
    negative = 0;
    for (int a = 0; a < 32; a++) begin
      metric = 0;
      for (int i = 0; i < 32; i++) metric += parity5(5'(a) & 5'(i)) ? -value[i] : value[i];
      if ((metric < 0 ? -metric : metric) > best) begin
        best = metric < 0 ? -metric : metric;
        best_a = a;
        negative = (metric < 0);
      end
    end
    return {5'(best_a), negative};
  endfunction

endclass

// Complex vector
class bdg_cvec;
  real re[];
  real im[];

  function new(int size = 0);
    re = new[size];
    im = new[size];
    foreach (re[n]) begin
      re[n] = 0.0;
      im[n] = 0.0;
    end
  endfunction

  function int size();
    return re.size();
  endfunction
endclass

// Real-valued helpers
class bdg_dsp;

  static function real pi();
    return 3.141592653589793;
  endfunction

  static function real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Root-raised-cosine impulse response, t in symbols, unit energy over one symbol
  static function real rrc(real t, real beta);
    real num;
    real den;
    real x;
    if (abs_real(t) < 1e-9) return 1.0 - beta + 4.0 * beta / pi();
    if (beta > 0.0 && abs_real(abs_real(t) - 1.0 / (4.0 * beta)) < 1e-9) begin
      x = pi() / (4.0 * beta);
      return beta / $sqrt(2.0) * ((1.0 + 2.0 / pi()) * $sin(x) + (1.0 - 2.0 / pi()) * $cos(x));
    end
    num = $sin(pi() * t * (1.0 - beta)) + 4.0 * beta * t * $cos(pi() * t * (1.0 + beta));
    den = pi() * t * (1.0 - (4.0 * beta * t) * (4.0 * beta * t));
    return num / den;
  endfunction

  // In-place radix-2 FFT, size a power of two
  static function void fft(ref real re[], ref real im[]);
    int  n;
    int  j;
    int  bit_value;
    real tr;
    real ti;
    real wr;
    real wi;
    real angle;
    n = re.size();
    j = 0;
    for (int i = 1; i < n; i++) begin
      bit_value = n >> 1;
      while (j & bit_value) begin
        j ^= bit_value;
        bit_value >>= 1;
      end
      j ^= bit_value;
      if (i < j) begin
        tr = re[i];
        re[i] = re[j];
        re[j] = tr;
        ti = im[i];
        im[i] = im[j];
        im[j] = ti;
      end
    end
    for (int len = 2; len <= n; len <<= 1) begin
      angle = -2.0 * pi() / real'(len);
      for (int start = 0; start < n; start += len)
      for (int k = 0; k < len / 2; k++) begin
        wr = $cos(angle * k);
        wi = $sin(angle * k);
        tr = re[start+k+len/2] * wr - im[start+k+len/2] * wi;
        ti = re[start+k+len/2] * wi + im[start+k+len/2] * wr;
        re[start+k+len/2] = re[start+k] - tr;
        im[start+k+len/2] = im[start+k] - ti;
        re[start+k] += tr;
        im[start+k] += ti;
      end
    end
  endfunction

  // Wrap a phase in cycles to [-0.5, 0.5)
  static function real wrap_cycles(real value);
    return value - $floor(value + 0.5);
  endfunction

endclass
