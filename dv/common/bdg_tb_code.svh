// One modcod entry with its code, and the bit order of the burst format

class bdg_tb_code;

  string name;
  bit qpsk;
  int codewords;
  int lift_m;
  int rows;
  int cols;
  int info_cols;
  bit [47:0] punct_mask;
  int circ_col[];
  int circ_shift[];
  bit circ_layer_end[];
  int code_base;

  bdg_ldpc_encoder encoder;
  bdg_ldpc_model decoder;

  function new(string name = "code");
    this.name = name;
    code_base = 0;
    codewords = 1;
  endfunction

  function void set_code(int lift_m, int rows, int cols, int info_cols, bit [47:0] punct_mask,
                         int circ_col[], int circ_shift[], bit circ_layer_end[]);
    this.lift_m = lift_m;
    this.rows = rows;
    this.cols = cols;
    this.info_cols = info_cols;
    this.punct_mask = punct_mask;
    this.circ_col = circ_col;
    this.circ_shift = circ_shift;
    this.circ_layer_end = circ_layer_end;
    encoder = new();
    encoder.load_code(lift_m, rows, cols, info_cols, punct_mask, circ_col, circ_shift,
                      circ_layer_end);
    decoder = new();
    decoder.load_code(lift_m, rows, cols, info_cols, punct_mask, circ_col, circ_shift,
                      circ_layer_end);
  endfunction

  // One of the shipped codes, from the generated table package
  function void load_shipped(int idx);
    int m;
    int len;
    int base;
    logic [bdg_codes_pkg::CIRC_W-1:0] word;
    int cols_list[];
    int shifts[];
    bit ends[];
    m = bdg_codes_pkg::CODE_LIFT_M[idx];
    len = bdg_codes_pkg::CODE_LEN[idx];
    base = bdg_codes_pkg::CODE_BASE[idx];
    name = bdg_codes_pkg::CODE_NAME[idx];
    code_base = base;
    cols_list = new[len];
    shifts = new[len];
    ends = new[len];
    for (int e = 0; e < len; e++) begin
      word = bdg_codes_pkg::CODE_IMAGE[base+e];
      ends[e] = word[16] || (e == len - 1);
      cols_list[e] = word[15:10];
      shifts[e] = int'(word[9:4]) * m + int'(word[3:0]);
    end
    set_code(m, bdg_codes_pkg::CODE_ROWS[idx], bdg_codes_pkg::CODE_COLS[idx],
             bdg_codes_pkg::CODE_INFO_COLS[idx], bdg_codes_pkg::CODE_PUNCT_MASK[idx], cols_list,
             shifts, ends);
  endfunction

  function int lift();
    return 64 * lift_m;
  endfunction

  function int info_bits();
    return info_cols * lift();
  endfunction

  function int payload_bits();
    return info_bits() - 32;
  endfunction

  function int tx_cols();
    int count;
    count = 0;
    for (int c = 0; c < cols; c++) if (!punct_mask[c]) count++;
    return count;
  endfunction

  function int tx_bits();
    return tx_cols() * lift();
  endfunction

  function int bits_per_symbol();
    return qpsk ? 2 : 1;
  endfunction

  function int payload_symbols();
    return tx_bits() / bits_per_symbol();
  endfunction

  function int circulants();
    return circ_col.size();
  endfunction

  // Codeword bit of lane-order position j inside column block c
  function int natural_index(int c, int j);
    return c * lift() + (j % 64) * lift_m + j / 64;
  endfunction

  // Modcod table entry as the package defines it
  function bdg_modcod_t entry();
    bdg_modcod_t value;
    value = '0;
    if (codewords >= (1 << $bits(value.codewords)))
      $fatal(1, "code %s: %0d codewords exceed the modcod entry's field", name, codewords);
    value.valid = 1'b1;
    value.qpsk = qpsk;
    value.codewords = CW_INDEX_W'(codewords);
    value.lift_m = LIFT_W'(lift_m);
    value.cols = COLS_W'(cols);
    value.rows = ROWS_W'(rows);
    value.info_cols = COLS_W'(info_cols);
    value.punct_mask = punct_mask;
    value.code_base = CODE_ADDR_W'(code_base);
    value.code_len = CODE_LEN_W'(circulants());
    return value;
  endfunction

  function bdg_circ_t circ_word(int e);
    bdg_circ_t value;
    value.layer_end = circ_layer_end[e];
    value.col = COLS_W'(circ_col[e]);
    value.shift_div = SHIFT_DIV_W'(circ_shift[e] / lift_m);
    value.shift_mod = SHIFT_MOD_W'(circ_shift[e] % lift_m);
    return value;
  endfunction

  // Information block of one codeword: payload, CRC-32, then randomization
  function void info_block(bit payload[], bit [31:0] derand_poly, bit [31:0] derand_seed,
                           output bit block[], output bit randomized[]);
    bit [31:0] crc;
    bit scramble[];
    int k;
    k = info_bits();
    if (payload.size() != k - 32)
      $fatal(1, "code %s: payload of %0d bits, %0d expected", name, payload.size(), k - 32);
    block = new[k];
    foreach (payload[n]) block[n] = payload[n];
    crc = bdg_crc32::of_bits(block, k - 32);
    for (int b = 0; b < 32; b++) block[k-32+b] = crc[b];
    bdg_lfsr::bits(derand_poly, derand_seed, k, scramble);
    randomized = new[k];
    foreach (block[n]) randomized[n] = block[n] ^ scramble[n];
  endfunction

  // Transmitted bits in air order from a randomized information block
  function void encode_air(bit randomized[], output bit air[]);
    bit info_natural[];
    bit codeword[];
    int count;
    int z;
    z = lift();
    info_natural = new[info_bits()];
    for (int c = 0; c < info_cols; c++)
    for (int j = 0; j < z; j++) info_natural[natural_index(c, j)] = randomized[c*z+j];
    encoder.encode(info_natural, codeword);
    air   = new[tx_bits()];
    count = 0;
    for (int c = 0; c < cols; c++) begin
      if (punct_mask[c]) continue;
      for (int j = 0; j < z; j++) air[count++] = codeword[natural_index(c, j)];
    end
  endfunction

  // Bit-exact decode of air-order LLRs; returns the randomized information block in delivery order
  function void decode_air(int air_llr[], int iter_cap, int norm, output bit randomized[],
                           output int iterations, output bit parity_ok);
    int llr[];
    bit hard[];
    int count;
    int z;
    z = lift();
    if (air_llr.size() != tx_bits())
      $fatal(1, "code %s: %0d LLRs, %0d expected", name, air_llr.size(), tx_bits());
    llr = new[cols * z];
    foreach (llr[i]) llr[i] = 0;
    count = 0;
    for (int c = 0; c < cols; c++) begin
      if (punct_mask[c]) continue;
      for (int j = 0; j < z; j++) llr[natural_index(c, j)] = air_llr[count++];
    end
    decoder.decode(llr, iter_cap, norm, hard, iterations, parity_ok);
    randomized = new[info_bits()];
    for (int c = 0; c < info_cols; c++)
    for (int j = 0; j < z; j++) randomized[c*z+j] = hard[natural_index(c, j)];
  endfunction

  function void describe();
    $display("code %s: %s C=%0d Z=%0d %0dx%0d info_cols=%0d punct=%h circulants=%0d", name,
             qpsk ? "QPSK" : "BPSK", codewords, lift(), rows, cols, info_cols, punct_mask,
             circulants());
  endfunction

endclass
