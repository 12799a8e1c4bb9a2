// LDPC encoder by back substitution over the parity column blocks
`ifndef BDG_LDPC_ENCODER_SV
`define BDG_LDPC_ENCODER_SV

class bdg_ldpc_encoder;

  int lift_m;
  int lift;
  int rows;
  int cols;
  int info_cols;
  bit [47:0] punct_mask;
  int circ_col[];
  int circ_shift[];
  bit circ_layer_end[];
  int layer_first[];
  int layer_degree[];

  // Solving order: layer solve_layer[k] gives parity column solve_col[k]
  int solve_layer[];
  int solve_col[];

  function new();
    lift_m = 0;
    lift   = 0;
  endfunction

  function void load_code(int lift_m, int rows, int cols, int info_cols, bit [47:0] punct_mask,
                          int circ_col[], int circ_shift[], bit circ_layer_end[]);
    int layer;
    int first;
    bit known[];
    bit used[];
    int unknown_count;
    int unknown_col;
    bit progress;
    int solved;

    this.lift_m = lift_m;
    this.lift = 64 * lift_m;
    this.rows = rows;
    this.cols = cols;
    this.info_cols = info_cols;
    this.punct_mask = punct_mask;
    this.circ_col = circ_col;
    this.circ_shift = circ_shift;
    this.circ_layer_end = circ_layer_end;

    layer_first = new[rows];
    layer_degree = new[rows];
    layer = 0;
    first = 0;
    foreach (circ_col[e])
    if (circ_layer_end[e]) begin
      if (layer >= rows) $fatal(1, "ldpc encoder: more layers than the %0d rows", rows);
      layer_first[layer]  = first;
      layer_degree[layer] = e + 1 - first;
      layer++;
      first = e + 1;
    end
    if (layer != rows) $fatal(1, "ldpc encoder: %0d layers marked, %0d rows given", layer, rows);

    // Each step takes a layer with exactly one parity column block still unknown. For a block
    // lower-triangular parity part this is plain back substitution, in whatever order the rows
    // are listed.
    known = new[cols];
    used  = new[rows];
    foreach (known[c]) known[c] = (c < info_cols);
    foreach (used[r]) used[r] = 0;
    solve_layer = new[cols - info_cols];
    solve_col = new[cols - info_cols];
    solved = 0;
    progress = 1;
    while (solved < cols - info_cols && progress) begin
      progress = 0;
      for (int r = 0; r < rows; r++) begin
        if (used[r]) continue;
        unknown_count = 0;
        unknown_col   = -1;
        for (int e = layer_first[r]; e < layer_first[r] + layer_degree[r]; e++)
        if (!known[circ_col[e]]) begin
          if (circ_col[e] != unknown_col) unknown_count++;
          unknown_col = circ_col[e];
        end
        if (unknown_count == 1) begin
          used[r] = 1;
          known[unknown_col] = 1;
          solve_layer[solved] = r;
          solve_col[solved] = unknown_col;
          solved++;
          progress = 1;
        end
      end
    end
    if (solved < cols - info_cols)
      $fatal(
          1,
          "ldpc encoder: %0d of %0d parity column blocks cannot be solved by back substitution",
          cols - info_cols - solved,
          cols - info_cols
      );
  endfunction

  function void encode(input bit info[], output bit codeword[]);
    int r;
    int target;
    int target_shift;
    bit sum;
    int weight;

    if (info.size() != info_cols * lift)
      $fatal(
          1, "ldpc encoder: %0d information bits given, %0d expected", info.size(), info_cols * lift
      );
    codeword = new[cols * lift];
    foreach (codeword[i]) codeword[i] = (i < info.size()) ? info[i] : 1'b0;

    foreach (solve_layer[k]) begin
      r = solve_layer[k];
      target = solve_col[k];
      target_shift = -1;
      for (int e = layer_first[r]; e < layer_first[r] + layer_degree[r]; e++)
      if (circ_col[e] == target) target_shift = circ_shift[e];
      for (int t = 0; t < lift; t++) begin
        sum = 0;
        for (int e = layer_first[r]; e < layer_first[r] + layer_degree[r]; e++)
        if (circ_col[e] != target) sum ^= codeword[circ_col[e]*lift+(t+circ_shift[e])%lift];
        codeword[target*lift+(t+target_shift)%lift] = sum;
      end
    end

    // Self-check of every check row
    weight = 0;
    for (int layer = 0; layer < rows; layer++)
    for (int t = 0; t < lift; t++) begin
      sum = 0;
      for (int e = layer_first[layer]; e < layer_first[layer] + layer_degree[layer]; e++)
      sum ^= codeword[circ_col[e]*lift+(circ_shift[e]+t)%lift];
      weight += sum;
    end
    if (weight != 0) $fatal(1, "ldpc encoder: %0d parity checks fail after encoding", weight);
  endfunction

endclass

`endif
