// Demapper testbench: burst generator and reference model
package dmp_tb_pkg;
  import bdg_pkg::*;

  localparam int AMPLITUDE = 8000;

  function automatic int parity6(int value);
    /* verilator no_inline_task */
    int p = 0;
    for (int i = 0; i < 6; i++) p ^= (value >> i) & 1;
    return p;
  endfunction

  // RM(32,6) bit i of index h
  function automatic int rm_bit(int h, int i);
    /* verilator no_inline_task */
    return (h & 1) ^ parity6(((h >> 1) & 31) & i);
  endfunction

  function automatic int sat16(real value);
    /* verilator no_inline_task */
    int r = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return r;
  endfunction

  function automatic real gauss();
    /* verilator no_inline_task */
    real u1, u2;
    u1 = ($urandom() + 1.0) / 4294967297.0;
    u2 = $urandom() / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  class burst_c;
    // Stimulus
    int burst_id;
    int preamble_len;
    int index;
    logic page;
    logic skip;
    bit pm;
    int sc_cycles;
    real phase;  // carrier phase error of a PM burst, radians
    real window_noise;  // noise power summed over the preamble estimate's window
    int seen_snr_pre;
    bdg_modcod_t entry;
    int m2m4_log2;
    int llr_scale;
    real esn0_db;
    int keep_symbols;  // symbols sent before END, -1 for all
    int reset_at = -1;  // cycles into the burst at which reset is applied
    int sym_i[$];
    int sym_q[$];
    // Header override for tie tests
    int header_i[128];
    bit header_forced;

    // Expected results
    int exp_index;
    int exp_margin;
    int exp_ntx;
    int exp_payload_symbols;
    int exp_llr[$];
    int exp_snr_pre;
    int exp_snr_pay;
    bit exp_truncated;
    bit exp_abort;
    bit exp_pm_qpsk;
    bit exp_hdr_sent;
    bit exp_done;

    function int total_symbols(int ntx_value, bit qpsk_value, int codewords_value);
      int s = qpsk_value ? ntx_value / 2 : ntx_value;
      return preamble_len + HEADER_SYMBOLS + codewords_value * (UW_SYMBOLS + s);
    endfunction
  endclass

  function automatic int entry_ntx(bdg_modcod_t e);
    /* verilator no_inline_task */
    int pc = 0;
    for (int c = 0; c < MAX_COLS_FMT; c++) pc += e.punct_mask[c];
    return (int'(e.cols) - pc) * 64 * int'(e.lift_m);
  endfunction

  // Build the transmitted and received symbols of a burst
  function automatic void generate_burst(burst_c b, bdg_cfg_t cfg, bdg_modcod_t table_entry);
    /* verilator no_inline_task */
    logic [23:0] lfsr = cfg.pre_seed;
    real sigma = AMPLITUDE / $sqrt(2.0 * (10.0 ** (b.esn0_db / 10.0)));
    int ntx = entry_ntx(table_entry);
    int codewords = table_entry.valid ? int'(table_entry.codewords) : 0;
    int pay_symbols = table_entry.qpsk ? ntx / 2 : ntx;
    real si, sq;
    real noise_i, noise_q;
    real turn_i = $cos(b.phase);
    real turn_q = $sin(b.phase);
    b.sym_i.delete();
    b.sym_q.delete();
    b.window_noise = 0.0;
    for (int k = 0; k < b.preamble_len; k++) begin
      si = lfsr[0] ? -AMPLITUDE : AMPLITUDE;
      lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg.pre_poly : 24'd0);
      noise_i = sigma * gauss();
      noise_q = sigma * gauss();
      if (k >= b.preamble_len / 2) b.window_noise += noise_i * noise_i + noise_q * noise_q;
      b.sym_i.push_back(sat16(si * turn_i + noise_i));
      b.sym_q.push_back(sat16(si * turn_q + noise_q));
    end
    for (int k = 0; k < HEADER_SYMBOLS; k++) begin
      if (b.header_forced) si = b.header_i[k];
      else si = rm_bit(b.index, k % 32) ? -AMPLITUDE : AMPLITUDE;
      b.sym_i.push_back(b.header_forced ? int'(si) : sat16(si + sigma * gauss()));
      b.sym_q.push_back(b.header_forced ? 0 : sat16(sigma * gauss()));
    end
    for (int c = 0; c < codewords; c++) begin
      for (int k = 0; k < UW_SYMBOLS; k++) begin
        si = cfg.unique_word[k] ? -AMPLITUDE : AMPLITUDE;
        b.sym_i.push_back(sat16(si + sigma * gauss()));
        b.sym_q.push_back(sat16(sigma * gauss()));
      end
      for (int k = 0; k < pay_symbols; k++) begin
        if (table_entry.qpsk) begin
          si = ($urandom() & 1) ? -AMPLITUDE / $sqrt(2.0) : AMPLITUDE / $sqrt(2.0);
          sq = ($urandom() & 1) ? -AMPLITUDE / $sqrt(2.0) : AMPLITUDE / $sqrt(2.0);
        end else begin
          si = ($urandom() & 1) ? -AMPLITUDE : AMPLITUDE;
          sq = 0.0;
        end
        b.sym_i.push_back(sat16(si + sigma * gauss()));
        b.sym_q.push_back(sat16(sq + sigma * gauss()));
      end
    end
    // The phase error turns the whole burst after the preamble too
    for (int k = b.preamble_len; k < b.sym_i.size(); k++) begin
      if (b.header_forced && k < b.preamble_len + HEADER_SYMBOLS) continue;
      si = b.sym_i[k];
      sq = b.sym_q[k];
      b.sym_i[k] = sat16(si * turn_i - sq * turn_q);
      b.sym_q[k] = sat16(si * turn_q + sq * turn_i);
    end
    // Trailing symbols the demapper must drop
    for (int k = 0; k < 5; k++) begin
      b.sym_i.push_back(sat16(sigma * gauss()));
      b.sym_q.push_back(sat16(sigma * gauss()));
    end
  endfunction

  // Header decoder written from the specification: direct transform
  function automatic void decode_header(burst_c b, int received, output int index,
                                        output int margin);
    /* verilator no_inline_task */
    longint y[32];
    longint w[32];
    longint best, second, mag;
    int best_a;
    for (int i = 0; i < 32; i++) y[i] = 0;
    for (int k = 0; k < HEADER_SYMBOLS; k++) begin
      if (b.preamble_len + k < received) y[k%32] += b.sym_i[b.preamble_len+k];
    end
    for (int a = 0; a < 32; a++) begin
      w[a] = 0;
      for (int i = 0; i < 32; i++) w[a] += parity6(a & i) ? -y[i] : y[i];
    end
    best   = -1;
    best_a = 0;
    for (int a = 0; a < 32; a++) begin
      mag = w[a] < 0 ? -w[a] : w[a];
      if (mag > best) begin
        best   = mag;
        best_a = a;
      end
    end
    second = 0;
    for (int a = 0; a < 32; a++) begin
      mag = w[a] < 0 ? -w[a] : w[a];
      if (a != best_a && mag > second) second = mag;
    end
    index  = best_a * 2 + (w[best_a] < 0 ? 1 : 0);
    margin = int'((best - second) >>> 6);
    if (margin > 65535) margin = 65535;
  endfunction

  function automatic int q88(real value);
    /* verilator no_inline_task */
    real v = value * 256.0;
    if (v >= 65535.0) return 65535;
    if (v <= 0.0) return 0;
    return $rtoi(v);
  endfunction

  function automatic int llr_of(real v, real gain);
    /* verilator no_inline_task */
    real x = v * gain;
    int  r = $rtoi($floor(x + 0.5));
    if (r > 31) r = 31;
    if (r < -31) r = -31;
    return r;
  endfunction

  // Floating-point model of the estimates and LLRs
  function automatic void model_burst(burst_c b, bdg_cfg_t cfg, bdg_modcod_t table_entry);
    /* verilator no_inline_task */
    int received = (b.keep_symbols < 0) ? b.sym_i.size() : b.keep_symbols;
    int ntx = entry_ntx(table_entry);
    int codewords, pay_symbols, total, nda, block, blocks, sym_index;
    real s1, s1_q, s2, n0, amp, gain_b, gain_q, gain_use_b, gain_use_q, m2, m4, es;
    real power, pairs;
    real est_b[$], est_q[$];
    bit est_ok[$];
    logic [23:0] lfsr = cfg.pre_seed;
    real p2, bsum2, bsum4;
    int bcount;
    bit qpsk;

    b.exp_llr.delete();
    decode_header(b, received, b.exp_index, b.exp_margin);
    b.exp_hdr_sent = (received >= b.preamble_len + HEADER_SYMBOLS);
    // A PM burst is BPSK, so a QPSK entry ends it like an empty one
    b.exp_pm_qpsk = b.pm && table_entry.valid && table_entry.qpsk;
    b.exp_abort = !table_entry.valid || b.exp_pm_qpsk;
    codewords = b.exp_abort ? 0 : int'(table_entry.codewords);
    qpsk = table_entry.qpsk;
    pay_symbols = qpsk ? ntx / 2 : ntx;
    b.exp_ntx = ntx;
    b.exp_payload_symbols = pay_symbols;
    total = b.preamble_len + HEADER_SYMBOLS + codewords * (UW_SYMBOLS + pay_symbols);
    b.exp_truncated = !b.exp_abort && codewords > 0 && received < total;
    if (b.exp_abort && received < b.preamble_len + HEADER_SYMBOLS) b.exp_truncated = 1;
    b.exp_done = 1;

    // Preamble estimate
    nda = b.preamble_len - b.preamble_len / 2;
    s1 = 0.0;
    s1_q = 0.0;
    s2 = 0.0;
    for (int k = 0; k < b.preamble_len; k++) begin
      if (k >= b.preamble_len / 2 && k < received) begin
        s1 += (lfsr[0] ? -1.0 : 1.0) * b.sym_i[k];
        s1_q += (lfsr[0] ? -1.0 : 1.0) * b.sym_q[k];
        s2 += 1.0 * b.sym_i[k] * b.sym_i[k] + 1.0 * b.sym_q[k] * b.sym_q[k];
      end
      lfsr = (lfsr >> 1) ^ (lfsr[0] ? cfg.pre_poly : 24'd0);
    end
    if (received >= b.preamble_len && b.pm) begin
      // Complex amplitude, with the noise term of abs(S1)^2 removed
      power = s1 * s1 + s1_q * s1_q;
      pairs = 1.0 * nda * (nda - 1);
      b.exp_snr_pre = (nda * s2 - power <= 0.0) ? 65535 : q88((power - s2) / (nda * s2 - power));
      es = (power - s2) / pairs;
      n0 = (nda * s2 - power) / pairs;
      if (es <= 0.0) gain_b = 0.0;
      else if (n0 <= 0.0) gain_b = 1.0e30;
      else gain_b = 4.0 * $sqrt(es) / n0 * b.llr_scale / 16.0;
    end else if (received >= b.preamble_len) begin
      b.exp_snr_pre = (nda * s2 - s1 * s1 <= 0.0) ? 65535 : q88(s1 * s1 / (nda * s2 - s1 * s1));
      amp = (s1 < 0 ? -s1 : s1) / nda;
      n0 = s2 / nda - amp * amp;
      gain_b = (n0 <= 0.0) ? 1.0e30 : 4.0 * amp / n0 * b.llr_scale / 16.0;
    end else begin
      b.exp_snr_pre = 0;
      gain_b = 0.0;
    end
    gain_q = gain_b / $sqrt(2.0);
    gain_use_b = gain_b;
    gain_use_q = gain_q;

    // Payload
    b.exp_snr_pay = 0;
    if (b.exp_abort || codewords == 0) return;
    block = 1 << ((b.m2m4_log2 < 7) ? 7 : b.m2m4_log2);
    bcount = 0;
    blocks = 0;
    bsum2 = 0.0;
    bsum4 = 0.0;
    sym_index = b.preamble_len + HEADER_SYMBOLS;
    for (int c = 0; c < codewords; c++) begin
      sym_index += UW_SYMBOLS;
      for (int k = 0; k < pay_symbols; k++) begin
        // The stream ends at the first missing symbol
        if (sym_index >= received) return;
        begin
          // Gain switch at the first symbol of block n >= 2
          if (bcount == 0 && blocks >= 2 && est_ok[blocks-2]) begin
            gain_use_b = est_b[blocks-2];
            gain_use_q = est_q[blocks-2];
          end
          if (qpsk) begin
            b.exp_llr.push_back(llr_of(b.sym_i[sym_index], gain_use_q));
            b.exp_llr.push_back(llr_of(b.sym_q[sym_index], gain_use_q));
          end else begin
            b.exp_llr.push_back(llr_of(b.sym_i[sym_index], gain_use_b));
          end
          p2 = 1.0 * b.sym_i[sym_index] * b.sym_i[sym_index] +
              1.0 * b.sym_q[sym_index] * b.sym_q[sym_index];
          bsum2 += p2;
          bsum4 += p2 * p2;
          bcount++;
          if (bcount == block) begin
            m2 = bsum2 / block;
            m4 = bsum4 / block;
            es = 2.0 * m2 * m2 - m4;
            es = (es > 0.0) ? $sqrt(es) : 0.0;
            n0 = m2 - es;
            if (es <= 0.0) b.exp_snr_pay = 0;
            else if (n0 <= 0.0) b.exp_snr_pay = 65535;
            else b.exp_snr_pay = q88(es / n0);
            est_ok.push_back(es > 0.0 && n0 > 0.0);
            est_b.push_back((es > 0.0 && n0 > 0.0) ? 4.0 * $sqrt(es
                            ) / n0 * b.llr_scale / 16.0 : 0.0);
            est_q.push_back((es > 0.0 && n0 > 0.0) ? 4.0 * $sqrt(es
                            ) / n0 * b.llr_scale / 16.0 / $sqrt(2.0) : 0.0);
            blocks++;
            bcount = 0;
            bsum2  = 0.0;
            bsum4  = 0.0;
          end
        end
        sym_index++;
      end
    end
  endfunction

endpackage
