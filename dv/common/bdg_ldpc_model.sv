// Bit-exact layered normalized min-sum model of the LDPC decoder
`ifndef BDG_LDPC_MODEL_SV
`define BDG_LDPC_MODEL_SV

class bdg_ldpc_model;

  localparam int PostMax = 511;
  localparam int MagMax = 127;

  int lift_m;
  int lift;
  int rows;
  int cols;
  int info_cols;
  bit [47:0] punct_mask;
  int circ_col[];
  int circ_shift[];
  bit circ_layer_end[];

  // Layer i holds circulants layer_first[i] to layer_first[i] + layer_degree[i] - 1
  int layer_first[];
  int layer_degree[];

  // State after the last decode, in codeword bit order
  int post[];
  int msg[];

  // Per-iteration trace of the last decode
  int iter_parity_fail[$];
  int iter_hard_changes[$];

  function new();
    lift_m = 0;
    lift = 0;
    rows = 0;
    cols = 0;
    info_cols = 0;
  endfunction

  static function int sat10(int value);
    if (value > PostMax) return PostMax;
    if (value < -PostMax) return -PostMax;
    return value;
  endfunction

  function void load_code(int lift_m, int rows, int cols, int info_cols, bit [47:0] punct_mask,
                          int circ_col[], int circ_shift[], bit circ_layer_end[]);
    int layer;
    int first;

    this.lift_m = lift_m;
    this.lift = 64 * lift_m;
    this.rows = rows;
    this.cols = cols;
    this.info_cols = info_cols;
    this.punct_mask = punct_mask;
    this.circ_col = circ_col;
    this.circ_shift = circ_shift;
    this.circ_layer_end = circ_layer_end;

    if (circ_col.size() != circ_shift.size() || circ_col.size() != circ_layer_end.size())
      $fatal(1, "ldpc model: circulant arrays differ in size");
    if (circ_col.size() == 0 || !circ_layer_end[circ_layer_end.size()-1])
      $fatal(1, "ldpc model: the last circulant must end a layer");

    // Layers from the end marks
    layer_first = new[rows];
    layer_degree = new[rows];
    layer = 0;
    first = 0;
    foreach (circ_col[e]) begin
      if (circ_col[e] < 0 || circ_col[e] >= cols)
        $fatal(1, "ldpc model: circulant %0d column %0d outside the code", e, circ_col[e]);
      if (circ_shift[e] < 0 || circ_shift[e] >= lift)
        $fatal(1, "ldpc model: circulant %0d shift %0d outside 0..Z-1", e, circ_shift[e]);
      if (circ_layer_end[e]) begin
        if (layer >= rows) $fatal(1, "ldpc model: more layers than the %0d rows", rows);
        layer_first[layer]  = first;
        layer_degree[layer] = e + 1 - first;
        for (int a = first; a <= e; a++)
        for (int b = a + 1; b <= e; b++)
        if (circ_col[a] == circ_col[b])
          $fatal(1, "ldpc model: layer %0d has two circulants on column %0d", layer, circ_col[a]);
        layer++;
        first = e + 1;
      end
    end
    if (layer != rows) $fatal(1, "ldpc model: %0d layers marked, %0d rows given", layer, rows);
  endfunction

  // Bit of column block col seen by check t of a circulant with shift s
  function int edge_bit(int col, int shift, int t);
    return col * lift + (t + shift) % lift;
  endfunction

  function void decode(input int llr[], input int iter_cap, input int norm, output bit hard[],
                       output int iterations, output bit parity_ok);
    int cap;
    bit ok;
    int degree;
    int first;
    int bit_index[];
    int read_post[];
    int q[];
    int mag[];
    bit sgn[];
    int min1;
    int min2;
    int min_index;
    bit sign_all;
    bit parity;
    int new_msg;
    int new_post;
    int parity_fails;
    int hard_changes;

    if (llr.size() != cols * lift)
      $fatal(1, "ldpc model: %0d LLRs given for a %0d-bit codeword", llr.size(), cols * lift);

    post = new[cols * lift];
    foreach (llr[i]) begin
      if (punct_mask[i/lift]) post[i] = 0;
      else post[i] = llr[i];
    end
    msg = new[circ_col.size() * lift];
    foreach (msg[i]) msg[i] = 0;
    iter_parity_fail.delete();
    iter_hard_changes.delete();

    cap = (iter_cap <= 0) ? 1 : iter_cap;
    iterations = 0;
    parity_ok = 0;

    while (1) begin
      iterations++;
      ok = 1;
      parity_fails = 0;
      hard_changes = 0;

      for (int layer = 0; layer < rows; layer++) begin
        degree = layer_degree[layer];
        first = layer_first[layer];
        bit_index = new[degree];
        read_post = new[degree];
        q = new[degree];
        mag = new[degree];
        sgn = new[degree];

        for (int t = 0; t < lift; t++) begin
          // Read and subtract
          parity   = 0;
          sign_all = 0;
          for (int e = 0; e < degree; e++) begin
            bit_index[e] = edge_bit(circ_col[first+e], circ_shift[first+e], t);
            read_post[e] = post[bit_index[e]];
            parity ^= (read_post[e] < 0);
            q[e]   = sat10(read_post[e] - msg[(first+e)*lift+t]);
            mag[e] = (q[e] < 0) ? -q[e] : q[e];
            if (mag[e] > MagMax) mag[e] = MagMax;
            sgn[e] = (q[e] < 0);
            sign_all ^= sgn[e];
          end
          if (parity) begin
            ok = 0;
            parity_fails++;
          end

          // Two minima, the first index on a tie
          min1 = MagMax + 1;
          min_index = 0;
          for (int e = 0; e < degree; e++)
          if (mag[e] < min1) begin
            min1 = mag[e];
            min_index = e;
          end
          min2 = MagMax;
          for (int e = 0; e < degree; e++) if (e != min_index && mag[e] < min2) min2 = mag[e];

          // New messages and write back
          for (int e = 0; e < degree; e++) begin
            new_msg = (((e == min_index) ? min2 : min1) * norm) >>> 4;
            if (sign_all ^ sgn[e]) new_msg = -new_msg;
            msg[(first+e)*lift+t] = new_msg;
            new_post = sat10(q[e] + new_msg);
            if ((new_post < 0) != (read_post[e] < 0)) begin
              ok = 0;
              hard_changes++;
            end
            post[bit_index[e]] = new_post;
          end
        end
      end

      iter_parity_fail.push_back(parity_fails);
      iter_hard_changes.push_back(hard_changes);
      if (ok) begin
        parity_ok = 1;
        break;
      end
      if (iterations >= cap) break;
    end

    hard = new[cols * lift];
    foreach (post[i]) hard[i] = (post[i] < 0);
  endfunction

  // Posterior of bank word column * m + word, lane
  function int bank_post(int column, int word, int lane);
    return post[column*lift+lane*lift_m+word];
  endfunction

  // Syndrome weight of a hard decision over all checks
  function int syndrome_weight(bit hard[]);
    int weight;
    bit parity;
    weight = 0;
    for (int layer = 0; layer < rows; layer++)
    for (int t = 0; t < lift; t++) begin
      parity = 0;
      for (int e = layer_first[layer]; e < layer_first[layer] + layer_degree[layer]; e++)
      parity ^= hard[edge_bit(circ_col[e], circ_shift[e], t)];
      weight += parity;
    end
    return weight;
  endfunction

endclass

`endif
