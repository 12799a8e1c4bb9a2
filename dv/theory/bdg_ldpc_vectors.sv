// Reference decoder on LLR vectors from a file, for the frame-error-rate script
`include "bdg_ldpc_model.sv"

module bdg_ldpc_vectors;

  initial begin
    bdg_ldpc_model model;
    string in_name;
    string out_name;
    int code;
    int frames;
    int cap;
    int norm;
    int in_file;
    int out_file;
    int bits;
    int length;
    int llr[];
    int circ_col[];
    int circ_shift[];
    bit circ_layer_end[];
    bit hard[];
    int iterations;
    bit parity_ok;
    logic [bdg_codes_pkg::CIRC_W-1:0] word;

    if (!$value$plusargs(
            "in=%s", in_name
        ) || !$value$plusargs(
            "out=%s", out_name
        ) || !$value$plusargs(
            "code=%d", code
        ) || !$value$plusargs(
            "frames=%d", frames
        ) || !$value$plusargs(
            "cap=%d", cap
        ) || !$value$plusargs(
            "norm=%d", norm
        ))
      $fatal(1, "usage: +in=FILE +out=FILE +code=N +frames=N +cap=N +norm=N");

    // Shipped code from the table image
    length = bdg_codes_pkg::CODE_LEN[code];
    circ_col = new[length];
    circ_shift = new[length];
    circ_layer_end = new[length];
    for (int e = 0; e < length; e++) begin
      word = bdg_codes_pkg::CODE_IMAGE[bdg_codes_pkg::CODE_BASE[code]+e];
      circ_layer_end[e] = word[16];
      circ_col[e] = int'(word[15:10]);
      circ_shift[e] = int'(word[9:4]) * bdg_codes_pkg::CODE_LIFT_M[code] + int'(word[3:0]);
    end
    model = new();
    model.load_code(bdg_codes_pkg::CODE_LIFT_M[code], bdg_codes_pkg::CODE_ROWS[code],
                    bdg_codes_pkg::CODE_COLS[code], bdg_codes_pkg::CODE_INFO_COLS[code],
                    bdg_codes_pkg::CODE_PUNCT_MASK[code], circ_col, circ_shift, circ_layer_end);
    bits = bdg_codes_pkg::CODE_COLS[code] * 64 * bdg_codes_pkg::CODE_LIFT_M[code];

    in_file = $fopen(in_name, "r");
    out_file = $fopen(out_name, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot open %s or %s", in_name, out_name);
    llr = new[bits];
    for (int f = 0; f < frames; f++) begin
      foreach (llr[i])
      if ($fscanf(in_file, "%d", llr[i]) != 1) $fatal(1, "frame %0d ends before bit %0d", f, i);
      model.decode(llr, cap, norm, hard, iterations, parity_ok);
      $fwrite(out_file, "%0d %0d", iterations, parity_ok);
      foreach (model.post[i]) $fwrite(out_file, " %0d", model.post[i]);
      $fwrite(out_file, "\n");
    end
    $fclose(in_file);
    $fclose(out_file);
    $finish;
  end

endmodule
