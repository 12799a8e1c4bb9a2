// LLR unit testbench classes: burst transactions and the fill model
package bdg_llr_tb_pkg;
  import bdg_pkg::*;

  // One burst on the demapper link
  class llr_burst;
    int id;
    bit skip;
    int codewords;
    int lift_m;
    int cols;
    bit [47:0] punct_mask;
    int cut_at;  // LLRs sent before END, -1 for all
    int llr[][];  // per codeword, in air order

    function int tx_cols();
      int n;
      n = 0;
      for (int c = 0; c < cols; c++) if (!punct_mask[c]) n++;
      return n;
    endfunction

    function int llrs_per_cw();
      return tx_cols() * 64 * lift_m;
    endfunction

    function int total_llrs();
      return skip ? 0 : codewords * llrs_per_cw();
    endfunction

    // Random geometry, small enough for quick runs
    function void randomize_burst(int id, int max_m, int max_cols, int max_cw);
      this.id = id;
      skip = ($urandom_range(0, 9) == 0);
      codewords = $urandom_range(1, max_cw);
      lift_m = $urandom_range(1, max_m);
      cols = $urandom_range(2, max_cols);
      punct_mask = '0;
      for (int c = 1; c < cols; c++) if ($urandom_range(0, 4) == 0) punct_mask[c] = 1'b1;
      if (tx_cols() == 0) punct_mask[0] = 1'b0;
      cut_at = -1;
      fill_llrs();
    endfunction

    function void fill_llrs();
      llr = new[codewords];
      foreach (llr[k]) begin
        llr[k] = new[llrs_per_cw()];
        for (int n = 0; n < llr[k].size(); n++) llr[k][n] = $urandom_range(0, 62) - 31;
      end
    endfunction

    function bdg_modcod_t modcod();
      bdg_modcod_t value;
      value = '0;
      value.valid = 1'b1;
      value.codewords = CW_INDEX_W'(codewords);
      value.lift_m = LIFT_W'(lift_m);
      value.cols = COLS_W'(cols);
      value.rows = ROWS_W'(1);
      value.info_cols = COLS_W'(1);
      value.punct_mask = punct_mask;
      return value;
    endfunction

    function bdg_desc_t desc(bdg_desc_kind_e kind);
      bdg_desc_t value;
      value = '0;
      value.kind = kind;
      value.burst_id = BURST_ID_W'(id);
      value.skip = skip;
      value.modcod = modcod();
      value.res.snr_pay = 16'(id * 7 + (kind == DESC_END ? 1 : 0));
      return value;
    endfunction
  endclass

  // Expected bank contents from the specification: column blocks in order,
  // zero words for punctured blocks, 64 LLRs per word, lane order
  class llr_fill_model;
    static function void expected_words(llr_burst burst, int cw,
                                        output logic [BANK_DATA_W-1:0] words[]);
      int n;
      int lane_value;
      int sent;
      words = new[burst.cols * burst.lift_m];
      n = 0;
      sent = (burst.cut_at < 0) ? burst.total_llrs() : burst.cut_at;
      for (int c = 0; c < burst.cols; c++) begin
        for (int w = 0; w < burst.lift_m; w++) begin
          logic [BANK_DATA_W-1:0] value;
          value = '0;
          if (!burst.punct_mask[c]) begin
            for (int j = 0; j < 64; j++) begin
              lane_value = 0;
              if (cw * burst.llrs_per_cw() + n < sent) lane_value = burst.llr[cw][n];
              value[10*j+:10] = 10'(lane_value);
              n++;
            end
          end
          words[c*burst.lift_m+w] = value;
        end
      end
    endfunction
  endclass

endpackage
