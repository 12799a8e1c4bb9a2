// One LDPC code as the testbench loads it, with the hand-made bring-up codes
`ifndef BDG_LDP_CODE_SV
`define BDG_LDP_CODE_SV

class bdg_ldp_code;

  string name;
  int lift_m;
  int rows;
  int cols;
  int info_cols;
  bit [47:0] punct_mask;
  int circ_col[];
  int circ_shift[];
  bit circ_layer_end[];

  function int lift();
    return 64 * lift_m;
  endfunction

  function int circulants();
    return circ_col.size();
  endfunction

  function int transmitted_cols();
    int count;
    count = 0;
    for (int c = 0; c < cols; c++) if (!punct_mask[c]) count++;
    return count;
  endfunction

  // Layers as lists of columns; the diagonal shift is kept small so the parity part stays simple
  function void from_layers(string name, int lift_m, int info_cols, int cols, bit [47:0] punct_mask,
                            int layer_cols[$][$], int shift_seed);
    int total;
    int e;
    int z;

    this.name = name;
    this.lift_m = lift_m;
    this.info_cols = info_cols;
    this.cols = cols;
    this.rows = layer_cols.size();
    this.punct_mask = punct_mask;
    z = 64 * lift_m;
    total = 0;
    foreach (layer_cols[r]) total += layer_cols[r].size();
    circ_col = new[total];
    circ_shift = new[total];
    circ_layer_end = new[total];
    e = 0;
    for (int r = 0; r < layer_cols.size(); r++)
    for (int k = 0; k < layer_cols[r].size(); k++) begin
      circ_col[e] = layer_cols[r][k];
      circ_shift[e] = (shift_seed * 7919 + e * e * 37 + e * 113 + r * 11) % z;
      circ_layer_end[e] = (k == layer_cols[r].size() - 1);
      e++;
    end
  endfunction

  // Degree 6 layers alternating with degree 3 layers that start on a column of the layer before
  function void bringup(int lift_m, bit punctured);
    int layers[$][$];
    if (!punctured) begin
      layers = '{
          '{0, 1, 2, 3, 4, 6},
          '{6, 5, 7},
          '{7, 0, 2, 4, 5, 8},
          '{8, 1, 9},
          '{9, 3, 5, 0, 1, 10},
          '{10, 2, 11}
      };
      from_layers($sformatf("bringup_z%0d", 64 * lift_m), lift_m, 6, 12, 48'h0, layers, lift_m);
    end else begin
      layers = '{
          '{5, 0, 1, 2, 3, 4},
          '{5, 6, 0},
          '{6, 1, 2, 5, 3, 7},
          '{7, 5, 8},
          '{8, 4, 0, 5, 2, 9},
          '{9, 5, 10}
      };
      from_layers($sformatf("bringup_punct_z%0d", 64 * lift_m), lift_m, 5, 11, 48'h20, layers,
                  lift_m + 3);
    end
  endfunction

  // Random block lower-triangular code: layer r solves parity column info_cols + r
  function void random_code(string name, int lift_m, int info_cols, int rows, int max_degree);
    int layers[$][$];
    int degree;
    int pick;
    int row[$];
    bit taken[];

    for (int r = 0; r < rows; r++) begin
      row.delete();
      taken = new[info_cols + r + 1];
      foreach (taken[c]) taken[c] = 0;
      degree = $urandom_range(max_degree, 2);
      if (degree > info_cols + r + 1) degree = info_cols + r + 1;
      row.push_back(info_cols + r);
      taken[info_cols+r] = 1;
      while (row.size() < degree) begin
        pick = $urandom_range(info_cols + r - 1, 0);
        if (!taken[pick]) begin
          taken[pick] = 1;
          row.push_back(pick);
        end
      end
      row.shuffle();
      layers.push_back(row);
    end
    from_layers(name, lift_m, info_cols, info_cols + rows, 48'h0, layers, $urandom_range(999, 1));
  endfunction

  // Layers of the given degrees on columns taken in turn, so that nearby layers share no column
  // and a short layer never waits on the writes of the long one before it
  function void rotating(string name, int lift_m, int cols, int degrees[$], int shift_seed);
    int layers[$][$];
    int row[$];
    int column;

    column = 0;
    foreach (degrees[r]) begin
      row.delete();
      for (int k = 0; k < degrees[r]; k++) begin
        row.push_back(column);
        column = (column + 1) % cols;
      end
      layers.push_back(row);
    end
    from_layers(name, lift_m, cols - degrees.size(), cols, 48'h0, layers, shift_seed);
  endfunction

  // One of the shipped codes from the generated table
  function void shipped(int index);
    logic [bdg_codes_pkg::CIRC_W-1:0] word;
    int length;
    name = bdg_codes_pkg::CODE_NAME[index];
    lift_m = bdg_codes_pkg::CODE_LIFT_M[index];
    rows = bdg_codes_pkg::CODE_ROWS[index];
    cols = bdg_codes_pkg::CODE_COLS[index];
    info_cols = bdg_codes_pkg::CODE_INFO_COLS[index];
    punct_mask = bdg_codes_pkg::CODE_PUNCT_MASK[index];
    length = bdg_codes_pkg::CODE_LEN[index];
    circ_col = new[length];
    circ_shift = new[length];
    circ_layer_end = new[length];
    for (int e = 0; e < length; e++) begin
      word = bdg_codes_pkg::CODE_IMAGE[bdg_codes_pkg::CODE_BASE[index]+e];
      circ_layer_end[e] = word[16];
      circ_col[e] = word[15:10];
      circ_shift[e] = word[9:4] * lift_m + word[3:0];
    end
  endfunction

  function void describe();
    $display("code %s: Z=%0d rows=%0d cols=%0d info_cols=%0d punct=%h circulants=%0d", name,
             lift(), rows, cols, info_cols, punct_mask, circulants());
  endfunction

endclass

`endif
