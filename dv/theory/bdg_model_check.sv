// Model programs for the theory scripts: CRC vectors, acquisition statistics, loop jitter,
// and an end-to-end run of the floating-point chain
module bdg_model_check;
  import bdg_pkg::*;
  import bdg_tb_pkg::*;

  string mode;
  string out_name;
  int fd;
  int seed;

  // Small quasi-cyclic test code with a lower-triangular parity part
  function automatic bdg_tb_code test_code(int lift_m, bit qpsk, int codewords);
    bdg_tb_code code;
    int layers[6][6];
    int degree[6];
    int cols[$];
    int shifts[$];
    bit ends[$];
    int z;
    layers = '{
        '{0, 1, 2, 3, 4, 6},
        '{6, 5, 7, 0, 0, 0},
        '{7, 0, 2, 4, 5, 8},
        '{8, 1, 9, 0, 0, 0},
        '{9, 3, 5, 0, 1, 10},
        '{10, 2, 11, 0, 0, 0}
    };
    degree = '{6, 3, 6, 3, 6, 3};
    z = 64 * lift_m;
    for (int r = 0; r < 6; r++)
    for (int k = 0; k < degree[r]; k++) begin
      cols.push_back(layers[r][k]);
      shifts.push_back((r * 37 + k * 101 + layers[r][k] * 13) % z);
      ends.push_back(k == degree[r] - 1);
    end
    code = new("test_6x12");
    code.qpsk = qpsk;
    code.codewords = codewords;
    code.set_code(lift_m, 6, 12, 6, 48'h0, cols, shifts, ends);
    return code;
  endfunction

  // CRC-32 vectors for the zlib comparison
  task automatic crc_vectors();
    bdg_rng rng;
    byte unsigned data[];
    bit [31:0] crc;
    int length;
    rng = new(seed);
    for (int v = 0; v < 200; v++) begin
      length = (v < 8) ? v : rng.range(1, 600);
      data   = new[length];
      foreach (data[n]) data[n] = 8'(rng.range(0, 255));
      crc = bdg_crc32::of_bytes(data);
      $fwrite(fd, "%08x ", crc);
      foreach (data[n]) $fwrite(fd, "%02x", data[n]);
      $fwrite(fd, "\n");
    end
  endtask

  // Detector statistics of the acquisition model on symbol-spaced preamble samples with AWGN
  task automatic acq_stats();
    bdg_rng rng;
    bdg_acq_model acq;
    bdg_acq_result res;
    bdg_cvec x;
    int trials;
    real esn0_db;
    real sigma;
    int true_h;
    real true_f;
    real phi;
    real ph;
    int noise_only;
    bit pre[];
    trials  = 200;
    esn0_db = -10.0;
    void'($value$plusargs("trials=%d", trials));
    void'($value$plusargs("esn0=%f", esn0_db));
    rng = new(seed);
    acq = new();
    acq.preamble_len = 1024;
    acq.seg_len = 16;
    acq.fft_size = 128;
    acq.win_sym = 32;
    acq.bin_limit = 48;
    acq.alpha = 0.0;
    acq.set_preamble(24'h00B400, 24'h00ACE1);
    pre   = acq.preamble;
    sigma = $sqrt(0.5 / $pow(10.0, esn0_db / 10.0));
    $fwrite(fd, "# P %0d L %0d N %0d W %0d bins %0d esn0 %f\n", acq.preamble_len, acq.seg_len,
            acq.fft_size, acq.win_sym, acq.bin_limit, esn0_db);
    for (int t = 0; t < 2 * trials; t++) begin
      noise_only = (t >= trials);
      true_h = rng.range(4, 2 * acq.win_sym - 5);
      // Frequency on the bin grid plus an offset, within the limit
      true_f = rng.uniform_range(-40.0, 40.0) / real'(acq.fft_size * acq.seg_len);
      phi = rng.uniform();
      // Samples at 2 per symbol, pulses ideal: the on-time sample carries the symbol
      x = new(2 * (acq.preamble_len + acq.win_sym) + 8);
      foreach (x.re[n]) begin
        x.re[n] = sigma * rng.gauss();
        x.im[n] = sigma * rng.gauss();
      end
      if (!noise_only)
        for (int k = 0; k < acq.preamble_len; k++) begin
          ph = 2.0 * bdg_dsp::pi() * (phi + true_f * real'(k));
          x.re[true_h+2*k] += (pre[k] ? -1.0 : 1.0) * $cos(ph);
          x.im[true_h+2*k] += (pre[k] ? -1.0 : 1.0) * $sin(ph);
        end
      res = new();
      acq.search(x, res);
      $fwrite(fd, "%0d %0d %0d %.9e %.9e %.9e %.9e %.6f %.9e\n", noise_only, true_h, res.hyp,
              true_f, res.freq, res.peak, res.noise_sum, res.cells, sigma * sigma);
    end
  endtask

  // Carrier loop alone on BPSK symbols with AWGN, Costas detector as the hardware's dd_mode = 0.
  // Writes the true phase error (NCO phase minus carrier phase, radians) of every symbol.
  task automatic pll_jitter();
    bdg_rng rng;
    bdg_track_model trk;
    bdg_cvec x;
    real esn0_db;
    real bn;
    real g1;
    real g2;
    real g3;
    real sigma;
    real ph;
    real ramp;
    int count;
    int order;
    real known_re[];
    real known_im[];
    bit qpsk_from[];
    int uw_at[$];
    real uw_re[];
    bit data;
    count = 200000;
    esn0_db = 0.0;
    bn = 0.001;
    ramp = 0.0;
    order = 2;
    void'($value$plusargs("symbols=%d", count));
    void'($value$plusargs("esn0=%f", esn0_db));
    void'($value$plusargs("bn=%f", bn));
    void'($value$plusargs("ramp=%f", ramp));
    void'($value$plusargs("order=%d", order));
    rng = new(seed);
    sigma = $sqrt(0.5 / $pow(10.0, esn0_db / 10.0));

    trk = new();
    trk.costas = 1;
    if (order == 3) bdg_profile_cfg::third_order(bn, g1, g2, g3);
    else begin
      bdg_profile_cfg::second_order(bn, g1, g2);
      g3 = 0.0;
    end
    trk.pll_k1 = g1;
    trk.pll_k2 = g2;
    trk.pll_k3 = g3;

    // Two samples per symbol with the symbol on even samples and zero between, so the
    // interpolator returns the symbol exactly and the timing loop is off
    x = new(2 * count + 8);
    known_re = new[count];
    known_im = new[count];
    qpsk_from = new[count];
    for (int k = 0; k < count; k++) begin
      data = rng.bit1();
      ph = 2.0 * bdg_dsp::pi() * (0.05 + 0.5 * ramp * real'(k) * real'(k));
      x.re[4+2*k] = (data ? -1.0 : 1.0) * $cos(ph) + sigma * rng.gauss();
      x.im[4+2*k] = (data ? -1.0 : 1.0) * $sin(ph) + sigma * rng.gauss();
      known_re[k] = 0.0;
      known_im[k] = 0.0;
      qpsk_from[k] = 0;
    end
    uw_re = new[64];
    trk.run(x, 4.0, 0.0, 0.05, count, known_re, known_im, qpsk_from, uw_at, uw_re);
    $fwrite(fd, "# esn0 %f bn %f order %0d g1 %.9e g2 %.9e g3 %.9e ramp %.3e\n", esn0_db, bn,
            order, g1, g2, g3, ramp);
    for (int k = 0; k < count; k++) begin
      ph = 2.0 * bdg_dsp::pi() * (0.05 + 0.5 * ramp * real'(k) * real'(k));
      $fwrite(fd, "%.9e\n", trk.theta_hist[k] - ph);
    end
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "crc";
    if (!$value$plusargs("out=%s", out_name)) out_name = "model_out.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    fd = $fopen(out_name, "w");
    if (fd == 0) $fatal(1, "cannot open %s", out_name);
    case (mode)
      "crc":   crc_vectors();
      "acq":   acq_stats();
      "pll":   pll_jitter();
      default: $fatal(1, "unknown mode %s", mode);
    endcase
    $fclose(fd);
    $display("model program %s done", mode);
    $finish;
  end

endmodule
