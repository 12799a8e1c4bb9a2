// Bit-exact model of the acquisition search over one window
`ifndef BDG_ACQ_MODEL_SV
`define BDG_ACQ_MODEL_SV

class bdg_acq_model;

  localparam int Sat18 = 131071;
  localparam int CordicSteps = 16;

  // Settings after clamping; in PM mode the pattern is the preamble's Pc chips
  int preamble_len;
  bit pm;
  int sc_cycles;
  int pattern_len;
  int seg_len;
  int fft_log2;
  int fft_size;
  int passes;
  int hyps;
  int segments;
  int bin_limit;
  int max_fft_log2;

  // Preamble bits and the window as the ring serves it (zeros past the stored end)
  bit chips[];
  int sample_i[];
  int sample_q[];

  // Cells of every hypothesis in natural bin order
  longint cell_mag[];
  int cell_i[];
  int cell_q[];
  int seg_i[];
  int seg_q[];

  // Detector state; in PM mode over pair cells
  int peak_hyp;
  int peak_bin;
  longint peak_mag;
  longint cells;
  longint mag_sum;
  longint hood;
  int frac_t;
  int frac_f;

  // PM chip timing
  int centre_hyp;
  longint timing_y;
  longint timing_x;
  int timing_shift;
  longint timing_l1;
  int timing_r;
  real timing_r_float;
  bit timing_float_valid;
  real timing_r_tolerance;

  // Twiddle table
  int cos_table[257];
  real cos_real[];
  real sin_real[];

  // Largest error of the fixed-point FFT against a floating-point DFT over all cells, in LSB
  real fft_max_error;

  function new(int max_fft = 1024);
    real value;
    max_fft_log2 = $clog2(max_fft);
    for (int r = 0; r <= 256; r++) begin
      value = 16384.0 * $cos(2.0 * 3.141592653589793 * real'(r) / 1024.0);
      cos_table[r] = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    end
  endfunction

  static function int sat18(longint value);
    if (value > Sat18) return Sat18;
    if (value < -Sat18 - 1) return -Sat18 - 1;
    return int'(value);
  endfunction

  static function int bitrev(int value, int width);
    int result;
    result = 0;
    for (int b = 0; b < width; b++) result |= ((value >> b) & 1) << (width - 1 - b);
    return result;
  endfunction

  static function longint isqrt(longint value);
    longint low;
    longint high;
    longint middle;
    low  = 0;
    high = 1 << 31;
    while (low < high) begin
      middle = (low + high + 1) >> 1;
      if (middle * middle <= value) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  function void twiddle(int k, output int wr, output int wi);
    int quadrant;
    int r;
    int cosine;
    int sine;
    quadrant = k >> 8;
    r = k % 256;
    case (quadrant)
      0: begin
        cosine = cos_table[r];
        sine   = cos_table[256-r];
      end
      1: begin
        cosine = -cos_table[256-r];
        sine   = cos_table[r];
      end
      default: begin
        cosine = -cos_table[r];
        sine   = -cos_table[256-r];
      end
    endcase
    wr = cosine;
    wi = -sine;
  endfunction

  // Settings of a job, with the clamps of the specification
  function void set_profile(bdg_pkg::bdg_acq_prof_t prof, bdg_pkg::bdg_carrier_prof_t carrier);
    int win_units;
    longint chip_count;
    preamble_len = prof.preamble_len;
    pm = (carrier.mode == bdg_pkg::CARRIER_PM);
    sc_cycles = carrier.sc_cycles;
    if (sc_cycles < 1) sc_cycles = 1;
    if (sc_cycles > bdg_pkg::SC_CYCLES_MAX) sc_cycles = bdg_pkg::SC_CYCLES_MAX;
    chip_count = 2 * longint'(sc_cycles) * preamble_len;
    if (chip_count > bdg_pkg::PM_CHIPS_MAX) chip_count = bdg_pkg::PM_CHIPS_MAX;
    pattern_len = pm ? int'(chip_count) : preamble_len;
    seg_len = prof.seg_len;
    if (seg_len < 8) seg_len = 8;
    if (seg_len > 64) seg_len = 64;
    fft_log2 = prof.fft_log2;
    if (fft_log2 < 6) fft_log2 = 6;
    if (fft_log2 > max_fft_log2) fft_log2 = max_fft_log2;
    fft_size = 1 << fft_log2;
    win_units = prof.win_sym >> 5;
    passes = (win_units < 1) ? 1 : (win_units > 32) ? 32 : win_units;
    hyps = 64 * passes;
    segments = (pattern_len + seg_len - 1) / seg_len;
    bin_limit = prof.bin_limit;
  endfunction

  // Clocks from the job handshake to the first res_valid, given the ring's wait over all passes
  function longint acq_time(longint ring_wait);
    if (pm) return 115 + ring_wait + longint'(passes) * (2 * pattern_len + 64 + 65 * fft_size + 60);
    return 114 + ring_wait + longint'(passes) * (2 * preamble_len + 64 + 65 * fft_size + 59);
  endfunction

  // In-place transform of the specification on one hypothesis
  function void fft_fixed(ref int re[], ref int im[]);
    int span;
    int u_re;
    int u_im;
    int v_re;
    int v_im;
    int block;
    int modulus;
    int p;
    int quarter;
    int n3;
    int e;
    int wr;
    int wi;
    longint product_re;
    longint product_im;
    int order[4];
    order = '{0, 2, 1, 3};
    for (int s = 0; s < fft_log2; s++) begin
      span = fft_size >> (s + 1);
      for (int base = 0; base < fft_size; base += 2 * span) begin
        block = base / (2 * span);
        for (int i = 0; i < span; i++) begin
          u_re = re[base+i];
          u_im = im[base+i];
          v_re = re[base+span+i];
          v_im = im[base+span+i];
          if ((s % 2 == 1) && (block % 2 == 1)) begin
            v_re = im[base+span+i];
            v_im = -re[base+span+i];
          end
          re[base+i] = sat18((longint'(u_re) + v_re + 1) >>> 1);
          im[base+i] = sat18((longint'(u_im) + v_im + 1) >>> 1);
          re[base+span+i] = sat18((longint'(u_re) - v_re + 1) >>> 1);
          im[base+span+i] = sat18((longint'(u_im) - v_im + 1) >>> 1);
        end
      end
      if ((s % 2 == 1) && (s <= fft_log2 - 2)) begin
        modulus = 4 * span;
        for (int t = 0; t < fft_size; t++) begin
          p = t % modulus;
          quarter = p / span;
          n3 = p % span;
          e = n3 * order[quarter];
          twiddle(e * 1024 / modulus, wr, wi);
          product_re = longint'(re[t]) * wr - longint'(im[t]) * wi + 8192;
          product_im = longint'(re[t]) * wi + longint'(im[t]) * wr + 8192;
          re[t] = sat18(product_re >>> 14);
          im[t] = sat18(product_im >>> 14);
        end
      end
    end
  endfunction

  function longint sample_at(int index, bit rail_q);
    if (index < 0 || index >= sample_i.size()) return 0;
    return rail_q ? sample_q[index] : sample_i[index];
  endfunction

  // Segment sums, transforms and magnitudes of every cell
  function void run_cells(bit check_float);
    int re[];
    int im[];
    longint sum_i;
    longint sum_q;
    int last;
    real float_re;
    real float_im;
    real angle;
    real error;

    seg_i = new[hyps * segments];
    seg_q = new[hyps * segments];
    cell_mag = new[hyps * fft_size];
    cell_i = new[hyps * fft_size];
    cell_q = new[hyps * fft_size];
    re = new[fft_size];
    im = new[fft_size];
    fft_max_error = 0.0;
    cos_real = new[fft_size];
    sin_real = new[fft_size];
    foreach (cos_real[k]) begin
      angle = 2.0 * 3.141592653589793 * real'(k) / real'(fft_size);
      cos_real[k] = $cos(angle);
      sin_real[k] = $sin(angle);
    end

    for (int h = 0; h < hyps; h++) begin
      for (int k = 0; k < fft_size; k++) begin
        re[k] = 0;
        im[k] = 0;
      end
      for (int k = 0; k < segments; k++) begin
        sum_i = 0;
        sum_q = 0;
        last  = (k + 1) * seg_len;
        if (last > pattern_len) last = pattern_len;
        for (int n = k * seg_len; n < last; n++)
        if (chips[n]) begin
          sum_i -= sample_at(h + 2 * n, 0);
          sum_q -= sample_at(h + 2 * n, 1);
        end else begin
          sum_i += sample_at(h + 2 * n, 0);
          sum_q += sample_at(h + 2 * n, 1);
        end
        re[k] = sat18(sum_i);
        im[k] = sat18(sum_q);
        seg_i[h*segments+k] = re[k];
        seg_q[h*segments+k] = im[k];
      end

      fft_fixed(re, im);
      for (int t = 0; t < fft_size; t++) begin
        int b;
        b = bitrev(t, fft_log2);
        cell_i[h*fft_size+b] = re[t];
        cell_q[h*fft_size+b] = im[t];
        cell_mag[h*fft_size+b] = longint'(re[t]) * re[t] + longint'(im[t]) * im[t];
      end

      // Fixed point against the exact DFT divided by N, on a few hypotheses
      if (check_float && (h % 16 == 0)) begin
        for (int b = 0; b < fft_size; b++) begin
          float_re = 0.0;
          float_im = 0.0;
          for (int k = 0; k < segments; k++) begin
            int turn;
            turn = (b * k) % fft_size;
            float_re += seg_i[h*segments+k] * cos_real[turn] + seg_q[h*segments+k] * sin_real[turn];
            float_im += seg_q[h*segments+k] * cos_real[turn] - seg_i[h*segments+k] * sin_real[turn];
          end
          float_re /= fft_size;
          float_im /= fft_size;
          error = $sqrt((float_re - cell_i[h*fft_size+b]) ** 2 +
                        (float_im - cell_q[h*fft_size+b]) ** 2);
          if (error > fft_max_error) fft_max_error = error;
        end
      end
    end
  endfunction

  function bit searched_bin(int b);
    int signed_bin;
    signed_bin = (b < fft_size / 2) ? b : b - fft_size;
    return (signed_bin <= bin_limit) && (-signed_bin <= bin_limit);
  endfunction

  function int signed_bin(int b);
    return (b < fft_size / 2) ? b : b - fft_size;
  endfunction

  function longint cell_value(int h, int b);
    if (h < 0 || h >= hyps) return 0;
    b = (b + fft_size) % fft_size;
    if (!searched_bin(b)) return 0;
    return cell_mag[h*fft_size+b];
  endfunction

  static function int parabola(longint below, longint centre, longint above);
    longint num;
    longint den;
    longint magnitude;
    num = above - below;
    den = 2 * (2 * centre - below - above);
    if (den == 0) return 0;
    magnitude = ((num < 0 ? -num : num) * 256) / den;
    return (num < 0) ? -int'(magnitude) : int'(magnitude);
  endfunction

  // Angle of (x, y) in cycles times 2^16
  static function bit [15:0] cordic(int x_in, int y_in);
    int angles[CordicSteps];
    longint x;
    longint y;
    longint x_next;
    int z;
    angles = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0};
    x = x_in;
    y = y_in;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 32768;
    end
    for (int i = 0; i < CordicSteps; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + angles[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - angles[i];
      end
      x = x_next;
    end
    return 16'(z);
  endfunction

  // Whole job: fills the result fields of the descriptor
  function void search(bdg_pkg::bdg_desc_t job, bit [23:0] poly, bit [23:0] seed, int window_i[],
                       int window_q[], bit check_float, output bdg_pkg::bdg_desc_t result);
    bit [23:0] state;
    longint y_below;
    longint y_above;
    longint noise;
    logic [127:0] lhs;
    logic [127:0] rhs;
    int pos;
    longint fbin;
    longint freq_product;
    logic [127:0] time_product;
    bit detect;

    set_profile(job.prof.acq, job.prof.carrier);
    chips = new[pattern_len];
    state = seed;
    for (int n = 0; n < pattern_len; n++)
    if (pm) begin
      chips[n] = state[0] ^ n[0];
      if (n % (2 * sc_cycles) == 2 * sc_cycles - 1)
        state = (state >> 1) ^ (state[0] ? poly : 24'h0);
    end else begin
      chips[n] = state[0];
      state = (state >> 1) ^ (state[0] ? poly : 24'h0);
    end
    sample_i = window_i;
    sample_q = window_q;
    run_cells(check_float);
    if (pm) begin
      search_pm(job, result);
      return;
    end

    // Peak in delivery order, the first one on a tie
    peak_mag = -1;
    peak_hyp = 0;
    peak_bin = 0;
    mag_sum = 0;
    cells = 0;
    for (int h = 0; h < hyps; h++)
    for (int t = 0; t < fft_size; t++) begin
      int b;
      b = bitrev(t, fft_log2);
      if (!searched_bin(b)) continue;
      cells++;
      mag_sum += cell_mag[h*fft_size+b];
      if (cell_mag[h*fft_size+b] > peak_mag) begin
        peak_mag = cell_mag[h*fft_size+b];
        peak_hyp = h;
        peak_bin = b;
      end
    end

    // Neighbourhood, CFAR and the two fractions
    hood = peak_mag + cell_value(peak_hyp - 1, peak_bin) + cell_value(peak_hyp + 1, peak_bin) +
        cell_value(peak_hyp, peak_bin - 1) + cell_value(peak_hyp, peak_bin + 1);
    lhs = 128'(256) * 128'(cells) * 128'(peak_mag);
    rhs = 128'(job.prof.acq.cfar_alpha) * 128'(mag_sum - hood);
    detect = (lhs > rhs);
    frac_t =
        parabola(cell_value(peak_hyp - 1, peak_bin), peak_mag, cell_value(peak_hyp + 1, peak_bin));
    frac_f =
        parabola(cell_value(peak_hyp, peak_bin - 1), peak_mag, cell_value(peak_hyp, peak_bin + 1));

    pos = 256 * peak_hyp + frac_t;
    fbin = 256 * longint'(signed_bin(peak_bin)) + frac_f;
    freq_product = (fbin * longint'(job.prof.acq.freq_scale)) >>> 8;
    noise = (mag_sum - hood) / cells;
    time_product = (128'(pos) * 128'(job.prof.sample_period)) >> 24;

    result = job;
    result.acq.detect = detect;
    result.acq.index = bdg_pkg::RING_INDEX_W'(pos >> 8);
    result.acq.index_frac = 8'(pos % 256);
    result.acq.freq = 32'(freq_product);
    result.acq.phase =
        cordic(cell_i[peak_hyp*fft_size+peak_bin], cell_q[peak_hyp*fft_size+peak_bin]);
    result.acq.amplitude = 16'((isqrt(peak_mag) > 65535) ? 65535 : isqrt(peak_mag));
    result.acq.peak = (peak_mag > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(peak_mag);
    result.acq.noise = (noise > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(noise);
    result.acq.peak_bin = 10'(peak_bin);
    result.acq.peak_hyp = 11'(peak_hyp);
    result.acq.arrival_time = job.win_time + 64'(time_product);
    result.flags.no_detect = !detect;
  endfunction

  // Pair cell of hypotheses h and h + 1, clamped to 36 bits
  function longint pair_mag(int h, int b);
    longint sum;
    sum = cell_mag[h*fft_size+b] + cell_mag[(h+1)*fft_size+b];
    return (sum > 64'hF_FFFF_FFFF) ? 64'hF_FFFF_FFFF : sum;
  endfunction

  // Pair cell as a neighbour: 0 when missing
  function longint pair_value(int h, int b);
    if (h < 0 || h >= hyps - 1) return 0;
    b = (b + fft_size) % fft_size;
    if (!searched_bin(b)) return 0;
    return pair_mag(h, b);
  endfunction

  // Detector on pair cells, chip timing by the arctangent of the signed neighbours
  function void search_pm(bdg_pkg::bdg_desc_t job, output bdg_pkg::bdg_desc_t result);
    longint noise;
    longint value;
    logic [127:0] lhs;
    logic [127:0] rhs;
    int pos;
    longint fbin;
    longint freq_product;
    logic [127:0] time_product;
    bit detect;
    longint c0_i;
    longint c0_q;
    longint cm_i;
    longint cm_q;
    longint cp_i;
    longint cp_q;
    int z;

    // Peak in delivery order: pair h is formed while hypothesis h + 1 streams
    peak_mag = -1;
    peak_hyp = 0;
    peak_bin = 0;
    mag_sum = 0;
    cells = 0;
    for (int h = 0; h < hyps - 1; h++)
    for (int t = 0; t < fft_size; t++) begin
      int b;
      b = bitrev(t, fft_log2);
      if (!searched_bin(b)) continue;
      value = pair_mag(h, b);
      cells++;
      mag_sum += value;
      if (value > peak_mag) begin
        peak_mag = value;
        peak_hyp = h;
        peak_bin = b;
      end
    end

    hood = peak_mag + pair_value(peak_hyp - 1, peak_bin) + pair_value(peak_hyp + 1, peak_bin) +
        pair_value(peak_hyp, peak_bin - 1) + pair_value(peak_hyp, peak_bin + 1);
    lhs = 128'(256) * 128'(cells) * 128'(peak_mag);
    rhs = 128'(job.prof.acq.cfar_alpha) * 128'(mag_sum - hood);
    detect = (lhs > rhs);
    frac_t = 0;
    frac_f =
        parabola(pair_value(peak_hyp, peak_bin - 1), peak_mag, pair_value(peak_hyp, peak_bin + 1));

    // Centre cell and its signed neighbours
    centre_hyp = (cell_mag[peak_hyp*fft_size+peak_bin] >= cell_mag[(peak_hyp+1)*fft_size+peak_bin]) ?
        peak_hyp : peak_hyp + 1;
    c0_i = cell_i[centre_hyp*fft_size+peak_bin];
    c0_q = cell_q[centre_hyp*fft_size+peak_bin];
    cm_i = (centre_hyp > 0) ? cell_i[(centre_hyp-1)*fft_size+peak_bin] : 0;
    cm_q = (centre_hyp > 0) ? cell_q[(centre_hyp-1)*fft_size+peak_bin] : 0;
    cp_i = (centre_hyp < hyps - 1) ? cell_i[(centre_hyp+1)*fft_size+peak_bin] : 0;
    cp_q = (centre_hyp < hyps - 1) ? cell_q[(centre_hyp+1)*fft_size+peak_bin] : 0;
    timing_y = (cm_i - cp_i) * c0_i + (cm_q - cp_q) * c0_q;
    timing_x = 2 * (c0_i * c0_i + c0_q * c0_q);
    timing_shift = 0;
    while ((timing_x >>> timing_shift) >= (1 << 17) || (timing_y >>> timing_shift) >= (1 << 17) ||
           (timing_y >>> timing_shift) < -(1 << 17))
    timing_shift++;
    z = int'($signed(cordic(int'(timing_x >>> timing_shift), int'(timing_y >>> timing_shift))));
    timing_r = (timing_x == 0) ? 0 : ((z + 32) >>> 6);
    timing_l1 = (timing_x >>> timing_shift) +
        ((timing_y < 0) ? -(timing_y >>> timing_shift) : (timing_y >>> timing_shift));
    timing_float_valid = (timing_x != 0) && (timing_l1 >= 64);
    timing_r_tolerance = (timing_l1 >= 1747) ? 1.0 : 9.0;
    timing_r_float = (timing_x == 0) ? 0.0 :
        512.0 * $atan(real'(timing_y) / real'(timing_x)) / 3.141592653589793;
    pos = 256 * centre_hyp - timing_r;
    if (pos < 0) pos = 0;
    if (pos > (1 << 19) - 1) pos = (1 << 19) - 1;

    fbin = 256 * longint'(signed_bin(peak_bin)) + frac_f;
    freq_product = (fbin * longint'(job.prof.acq.freq_scale)) >>> 8;
    noise = (mag_sum - hood) / cells;
    time_product = (128'(pos) * 128'(job.prof.sample_period)) >> 24;

    result = job;
    result.acq.detect = detect;
    result.acq.index = bdg_pkg::RING_INDEX_W'(pos >> 8);
    result.acq.index_frac = 8'(pos % 256);
    result.acq.freq = 32'(freq_product);
    result.acq.phase = cordic(int'(c0_i), int'(c0_q));
    result.acq.amplitude = 16'((isqrt(peak_mag) > 65535) ? 65535 : isqrt(peak_mag));
    result.acq.peak = (peak_mag > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(peak_mag);
    result.acq.noise = (noise > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(noise);
    result.acq.peak_bin = 10'(peak_bin);
    result.acq.peak_hyp = 11'(peak_hyp);
    result.acq.arrival_time = job.win_time + 64'(time_product);
    result.flags.no_detect = !detect;
  endfunction

  // Angle of the centre cell in cycles times 2^16, by a floating-point arctangent
  function real centre_angle_float();
    real angle;
    angle = $atan2(real'(cell_q[centre_hyp*fft_size+peak_bin]),
                   real'(cell_i[centre_hyp*fft_size+peak_bin]));
    return angle / (2.0 * 3.141592653589793) * 65536.0;
  endfunction

  function int centre_l1();
    int re;
    int im;
    re = cell_i[centre_hyp*fft_size+peak_bin];
    im = cell_q[centre_hyp*fft_size+peak_bin];
    return ((re < 0) ? -re : re) + ((im < 0) ? -im : im);
  endfunction

  // Cell magnitude as the exact DFT divided by N would give it
  function real float_cell_mag(int h, int b);
    real float_re;
    real float_im;
    real angle;
    float_re = 0.0;
    float_im = 0.0;
    for (int k = 0; k < segments; k++) begin
      angle = -2.0 * 3.141592653589793 * real'((b * k) % fft_size) / real'(fft_size);
      float_re += seg_i[h*segments+k] * $cos(angle) - seg_q[h*segments+k] * $sin(angle);
      float_im += seg_i[h*segments+k] * $sin(angle) + seg_q[h*segments+k] * $cos(angle);
    end
    return (float_re * float_re + float_im * float_im) / (real'(fft_size) * real'(fft_size));
  endfunction

  // Peak amplitude in floating point: the peak cell, or the peak pair in PM mode
  function real float_peak_amplitude();
    if (pm)
      return $sqrt(float_cell_mag(peak_hyp, peak_bin) + float_cell_mag(peak_hyp + 1, peak_bin));
    return $sqrt(float_cell_mag(peak_hyp, peak_bin));
  endfunction

endclass

`endif
