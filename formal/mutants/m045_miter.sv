// Row 45 miter: the magnitude stage as written (gold) and with the row
// applied (gate), each feeding a detector of its own, with shared inputs.
// The job's script ties the gate side's RAM read data to the gold side's.
// That stands for the real RAMs only while both see the same ports, so the
// ports are asserted equal below.
module bdg_acq_flag_miter #(
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W   = 18
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic                pm_mode,
    input logic [         3:0] fft_log2,
    input logic [         9:0] bin_limit,
    input logic                in_valid,
    input logic [2*RAIL_W-1:0] in_data,
    input logic                finish
);

  bdg_acq_flag_side #(
      .MUTANT  (1'b0),
      .MAX_LOG2(MAX_LOG2),
      .RAIL_W  (RAIL_W)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .pm_mode          (pm_mode),
      .fft_log2         (fft_log2),
      .bin_limit        (bin_limit),
      .in_valid         (in_valid),
      .in_data          (in_data),
      .finish           (finish),
      .cell_valid       (),
      .cell_end         (),
      .cell_bin         (),
      .cell_searched    (),
      .cell_mag         (),
      .cell_data        (),
      .cell_data_late   (),
      .cell_early_larger(),
      .mag_busy         (),
      .done             (),
      .peak_busy        (),
      .peak_mag         (),
      .peak_hyp         (),
      .peak_bin         (),
      .peak_re          (),
      .peak_im          (),
      .time_prev        (),
      .time_next        (),
      .freq_prev        (),
      .freq_next        (),
      .cell_sum         (),
      .cell_count       (),
      .chip_hyp         (),
      .chip_centre      (),
      .chip_early       (),
      .chip_late        ()
  );

  bdg_acq_flag_side #(
      .MUTANT  (1'b1),
      .MAX_LOG2(MAX_LOG2),
      .RAIL_W  (RAIL_W)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .pm_mode          (pm_mode),
      .fft_log2         (fft_log2),
      .bin_limit        (bin_limit),
      .in_valid         (in_valid),
      .in_data          (in_data),
      .finish           (finish),
      .cell_valid       (),
      .cell_end         (),
      .cell_bin         (),
      .cell_searched    (),
      .cell_mag         (),
      .cell_data        (),
      .cell_data_late   (),
      .cell_early_larger(),
      .mag_busy         (),
      .done             (),
      .peak_busy        (),
      .peak_mag         (),
      .peak_hyp         (),
      .peak_bin         (),
      .peak_re          (),
      .peak_im          (),
      .time_prev        (),
      .time_next        (),
      .freq_prev        (),
      .freq_next        (),
      .cell_sum         (),
      .cell_count       (),
      .chip_hyp         (),
      .chip_centre      (),
      .chip_early       (),
      .chip_late        ()
  );

  // The unit clamps the FFT size to 64 to 1,024 points. Any non-zero size
  // is enough here, because only bin 0 has to be searched.
  always_comb assume (fft_log2 != 4'd0);

  // Job tracking: a PM run is a stretch with pm_mode high in every clock
  // since the detector was last cleared
  logic first;
  logic held;
  logic pm_run;
  logic first_due;
  logic last3_end;

  initial begin
    first = 1'b1;
    held  = 1'b0;
  end

  always_ff @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n || clear) begin
      held <= 1'b1;
    end else if (!pm_mode) begin
      held <= 1'b0;
    end
  end

  assign pm_run = held && pm_mode;

  // Whether the next cell to reach the detector, or to leave stage 3 of
  // the magnitude stage, opens a frame
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      first_due <= 1'b1;
      last3_end <= 1'b1;
    end else begin
      if (u_gold.cell_valid) begin
        first_due <= u_gold.cell_end;
      end
      if (u_gold.g_mag.u_mag.v3) begin
        last3_end <= u_gold.g_mag.u_mag.end3;
      end
    end
  end

  // Same state on both sides, apart from the early flags of the detector
  logic same_mag;
  logic same_det;
  logic same_ram_ports;
  logic same_flags;

  always_comb begin
    same_mag = u_gold.g_mag.u_mag.pos == u_gate.g_mag.u_mag.pos;
    same_mag &= u_gold.g_mag.u_mag.v1 == u_gate.g_mag.u_mag.v1;
    same_mag &= u_gold.g_mag.u_mag.bin1 == u_gate.g_mag.u_mag.bin1;
    same_mag &= u_gold.g_mag.u_mag.end1 == u_gate.g_mag.u_mag.end1;
    same_mag &= u_gold.g_mag.u_mag.data1 == u_gate.g_mag.u_mag.data1;
    same_mag &= u_gold.g_mag.u_mag.square_re == u_gate.g_mag.u_mag.square_re;
    same_mag &= u_gold.g_mag.u_mag.square_im == u_gate.g_mag.u_mag.square_im;
    same_mag &= u_gold.g_mag.u_mag.cross_re == u_gate.g_mag.u_mag.cross_re;
    same_mag &= u_gold.g_mag.u_mag.cross_im == u_gate.g_mag.u_mag.cross_im;
    same_mag &= u_gold.g_mag.u_mag.v2 == u_gate.g_mag.u_mag.v2;
    same_mag &= u_gold.g_mag.u_mag.bin2 == u_gate.g_mag.u_mag.bin2;
    same_mag &= u_gold.g_mag.u_mag.end2 == u_gate.g_mag.u_mag.end2;
    same_mag &= u_gold.g_mag.u_mag.data2 == u_gate.g_mag.u_mag.data2;
    same_mag &= u_gold.g_mag.u_mag.square_sum == u_gate.g_mag.u_mag.square_sum;
    same_mag &= u_gold.g_mag.u_mag.cross_sum == u_gate.g_mag.u_mag.cross_sum;
    same_mag &= u_gold.g_mag.u_mag.v3 == u_gate.g_mag.u_mag.v3;
    same_mag &= u_gold.g_mag.u_mag.bin3 == u_gate.g_mag.u_mag.bin3;
    same_mag &= u_gold.g_mag.u_mag.end3 == u_gate.g_mag.u_mag.end3;
    same_mag &= u_gold.g_mag.u_mag.in_limit3 == u_gate.g_mag.u_mag.in_limit3;
    same_mag &= u_gold.g_mag.u_mag.data3 == u_gate.g_mag.u_mag.data3;
    same_mag &= u_gold.g_mag.u_mag.mag3 == u_gate.g_mag.u_mag.mag3;
    same_mag &= u_gold.g_mag.u_mag.have_early == u_gate.g_mag.u_mag.have_early;
    same_mag &= u_gold.g_mag.u_mag.v4 == u_gate.g_mag.u_mag.v4;
    same_mag &= u_gold.g_mag.u_mag.bin4 == u_gate.g_mag.u_mag.bin4;
    same_mag &= u_gold.g_mag.u_mag.end4 == u_gate.g_mag.u_mag.end4;
    same_mag &= u_gold.g_mag.u_mag.in_limit4 == u_gate.g_mag.u_mag.in_limit4;
    same_mag &= u_gold.g_mag.u_mag.mag4 == u_gate.g_mag.u_mag.mag4;
    same_mag &= u_gold.g_mag.u_mag.data4 == u_gate.g_mag.u_mag.data4;
    same_mag &= u_gold.g_mag.u_mag.data4_late == u_gate.g_mag.u_mag.data4_late;
    same_mag &= u_gold.g_mag.u_mag.early_larger4 == u_gate.g_mag.u_mag.early_larger4;
  end

  always_comb begin
    same_det = u_gold.u_det.hyp == u_gate.u_det.hyp;
    same_det &= u_gold.u_det.buffer == u_gate.u_det.buffer;
    same_det &= u_gold.u_det.buffer_prev == u_gate.u_det.buffer_prev;
    same_det &= u_gold.u_det.sum_lo == u_gate.u_det.sum_lo;
    same_det &= u_gold.u_det.sum_mid == u_gate.u_det.sum_mid;
    same_det &= u_gold.u_det.sum_hi == u_gate.u_det.sum_hi;
    same_det &= u_gold.u_det.carry_lo == u_gate.u_det.carry_lo;
    same_det &= u_gold.u_det.carry_mid == u_gate.u_det.carry_mid;
    same_det &= u_gold.u_det.cell_count == u_gate.u_det.cell_count;
    same_det &= u_gold.u_det.frame_max_valid == u_gate.u_det.frame_max_valid;
    same_det &= u_gold.u_det.frame_max.mag == u_gate.u_det.frame_max.mag;
    same_det &= u_gold.u_det.frame_max.hyp == u_gate.u_det.frame_max.hyp;
    same_det &= u_gold.u_det.frame_max.bin == u_gate.u_det.frame_max.bin;
    same_det &= u_gold.u_det.frame_max.re == u_gate.u_det.frame_max.re;
    same_det &= u_gold.u_det.frame_max.im == u_gate.u_det.frame_max.im;
    same_det &= u_gold.u_det.frame_max.time_prev == u_gate.u_det.frame_max.time_prev;
    same_det &= u_gold.u_det.frame_max.time_next == u_gate.u_det.frame_max.time_next;
    same_det &= u_gold.u_det.frame_max.freq_prev == u_gate.u_det.frame_max.freq_prev;
    same_det &= u_gold.u_det.frame_max.freq_next == u_gate.u_det.frame_max.freq_next;
    same_det &= u_gold.u_det.frame_max.late == u_gate.u_det.frame_max.late;
    same_det &= u_gold.u_det.frame_max.outer_early == u_gate.u_det.frame_max.outer_early;
    same_det &= u_gold.u_det.frame_max.outer_late == u_gate.u_det.frame_max.outer_late;
    same_det &= u_gold.u_det.read_state == u_gate.u_det.read_state;
    same_det &= u_gold.u_det.wait_valid == u_gate.u_det.wait_valid;
    same_det &= u_gold.u_det.read_pending == u_gate.u_det.read_pending;
    same_det &= u_gold.u_det.read_tail == u_gate.u_det.read_tail;
    same_det &= u_gold.u_det.read_slot == u_gate.u_det.read_slot;
    same_det &= u_gold.u_det.wait_cell.mag == u_gate.u_det.wait_cell.mag;
    same_det &= u_gold.u_det.wait_cell.hyp == u_gate.u_det.wait_cell.hyp;
    same_det &= u_gold.u_det.wait_cell.bin == u_gate.u_det.wait_cell.bin;
    same_det &= u_gold.u_det.wait_cell.re == u_gate.u_det.wait_cell.re;
    same_det &= u_gold.u_det.wait_cell.im == u_gate.u_det.wait_cell.im;
    same_det &= u_gold.u_det.wait_cell.time_prev == u_gate.u_det.wait_cell.time_prev;
    same_det &= u_gold.u_det.wait_cell.time_next == u_gate.u_det.wait_cell.time_next;
    same_det &= u_gold.u_det.wait_cell.freq_prev == u_gate.u_det.wait_cell.freq_prev;
    same_det &= u_gold.u_det.wait_cell.freq_next == u_gate.u_det.wait_cell.freq_next;
    same_det &= u_gold.u_det.wait_cell.late == u_gate.u_det.wait_cell.late;
    same_det &= u_gold.u_det.wait_cell.outer_early == u_gate.u_det.wait_cell.outer_early;
    same_det &= u_gold.u_det.wait_cell.outer_late == u_gate.u_det.wait_cell.outer_late;
    same_det &= u_gold.u_det.wait_buffer == u_gate.u_det.wait_buffer;
    same_det &= u_gold.u_det.wait_buffer_prev == u_gate.u_det.wait_buffer_prev;
    same_det &= u_gold.u_det.peak_valid == u_gate.u_det.peak_valid;
    same_det &= u_gold.u_det.peak.mag == u_gate.u_det.peak.mag;
    same_det &= u_gold.u_det.peak.hyp == u_gate.u_det.peak.hyp;
    same_det &= u_gold.u_det.peak.bin == u_gate.u_det.peak.bin;
    same_det &= u_gold.u_det.peak.re == u_gate.u_det.peak.re;
    same_det &= u_gold.u_det.peak.im == u_gate.u_det.peak.im;
    same_det &= u_gold.u_det.peak.time_prev == u_gate.u_det.peak.time_prev;
    same_det &= u_gold.u_det.peak.time_next == u_gate.u_det.peak.time_next;
    same_det &= u_gold.u_det.peak.freq_prev == u_gate.u_det.peak.freq_prev;
    same_det &= u_gold.u_det.peak.freq_next == u_gate.u_det.peak.freq_next;
    same_det &= u_gold.u_det.peak.late == u_gate.u_det.peak.late;
    same_det &= u_gold.u_det.peak.outer_early == u_gate.u_det.peak.outer_early;
    same_det &= u_gold.u_det.peak.outer_late == u_gate.u_det.peak.outer_late;
    same_det &= u_gold.u_det.end_state == u_gate.u_det.end_state;
  end

  always_comb begin
    same_ram_ports = u_gold.g_mag.u_mag.u_hold.rd_en == u_gate.g_mag.u_mag.u_hold.rd_en;
    same_ram_ports &= u_gold.g_mag.u_mag.u_hold.rd_addr == u_gate.g_mag.u_mag.u_hold.rd_addr;
    same_ram_ports &= u_gold.g_mag.u_mag.u_hold.wr_en == u_gate.g_mag.u_mag.u_hold.wr_en;
    same_ram_ports &= u_gold.g_mag.u_mag.u_hold.wr_addr == u_gate.g_mag.u_mag.u_hold.wr_addr;
    same_ram_ports &= u_gold.g_mag.u_mag.u_hold.wr_data == u_gate.g_mag.u_mag.u_hold.wr_data;
    same_ram_ports &= u_gold.u_det.u_buffer.rd_en == u_gate.u_det.u_buffer.rd_en;
    same_ram_ports &= u_gold.u_det.u_buffer.rd_addr == u_gate.u_det.u_buffer.rd_addr;
    same_ram_ports &= u_gold.u_det.u_buffer.wr_en == u_gate.u_det.u_buffer.wr_en;
    same_ram_ports &= u_gold.u_det.u_buffer.wr_addr == u_gate.u_det.u_buffer.wr_addr;
    same_ram_ports &= u_gold.u_det.u_buffer.wr_data == u_gate.u_det.u_buffer.wr_data;
  end

  always_comb begin
    same_flags = u_gold.u_det.frame_max.early_larger == u_gate.u_det.frame_max.early_larger;
    same_flags &= u_gold.u_det.wait_cell.early_larger == u_gate.u_det.wait_cell.early_larger;
    same_flags &= u_gold.u_det.peak.early_larger == u_gate.u_det.peak.early_larger;
  end

  // Both copies power up alike, RAM contents included
  always_comb begin
    if (first) begin
      assume (same_mag && same_det && same_flags);
    end
  end

  always_comb begin
    assert (same_mag);
    assert (same_det);
    assert (same_ram_ports);
  end

  // Frame order in a PM run: a cell that follows the end of a frame, or
  // the clear, is bin 0, which every FFT size searches
  logic prev2_end;
  logic prev1_end;
  logic prev0_end;

  assign prev2_end = u_gold.g_mag.u_mag.v3 ? u_gold.g_mag.u_mag.end3 : last3_end;
  assign prev1_end = u_gold.g_mag.u_mag.v2 ? u_gold.g_mag.u_mag.end2 : prev2_end;
  assign prev0_end = u_gold.g_mag.u_mag.v1 ? u_gold.g_mag.u_mag.end1 : prev1_end;

  always_comb begin
    if (pm_run) begin
      assert (!prev0_end || u_gold.g_mag.u_mag.pos == '0);
      assert (!(u_gold.g_mag.u_mag.v1 && prev1_end) || u_gold.g_mag.u_mag.bin1 == '0);
      assert (!(u_gold.g_mag.u_mag.v2 && prev2_end) || u_gold.g_mag.u_mag.bin2 == '0);
      assert (!(u_gold.g_mag.u_mag.v3 && last3_end)
              || (u_gold.g_mag.u_mag.bin3 == '0 && u_gold.g_mag.u_mag.in_limit3));
      assert (!u_gold.g_mag.u_mag.v4 || u_gold.g_mag.u_mag.end4 == last3_end);
      assert (!(u_gold.g_mag.u_mag.v4 && first_due)
              || (u_gold.g_mag.u_mag.bin4 == '0 && u_gold.g_mag.u_mag.in_limit4));
      assert (u_gold.g_mag.u_mag.have_early || (first_due && !u_gold.g_mag.u_mag.v4));
      assert (!u_gold.g_mag.u_mag.have_early || u_gold.g_mag.u_mag.v4 || first_due == last3_end);
      assert (u_gold.u_det.frame_max_valid == !first_due);
    end
  end

  // Early flags agree wherever a PM run reads them
  always_comb begin
    if (pm_run && u_gold.u_det.frame_max_valid) begin
      assert (u_gold.u_det.frame_max.early_larger == u_gate.u_det.frame_max.early_larger);
    end
    if (pm_run && u_gold.u_det.wait_valid) begin
      assert (u_gold.u_det.wait_cell.early_larger == u_gate.u_det.wait_cell.early_larger);
    end
    if (pm_run && u_gold.u_det.peak_valid) begin
      assert (u_gold.u_det.peak.early_larger == u_gate.u_det.peak.early_larger);
    end
  end

  // Outputs. The peak's value and chip timing cells must agree outside PM,
  // and in a PM run once the detector holds a peak.
  always_comb begin
    assert (u_gold.cell_valid == u_gate.cell_valid);
    assert (u_gold.cell_end == u_gate.cell_end);
    assert (u_gold.cell_bin == u_gate.cell_bin);
    assert (u_gold.cell_searched == u_gate.cell_searched);
    assert (u_gold.cell_mag == u_gate.cell_mag);
    assert (u_gold.cell_data == u_gate.cell_data);
    assert (u_gold.cell_data_late == u_gate.cell_data_late);
    assert (u_gold.mag_busy == u_gate.mag_busy);
    assert (u_gold.done == u_gate.done);
    assert (u_gold.peak_busy == u_gate.peak_busy);
    assert (u_gold.peak_mag == u_gate.peak_mag);
    assert (u_gold.peak_hyp == u_gate.peak_hyp);
    assert (u_gold.peak_bin == u_gate.peak_bin);
    assert (u_gold.time_prev == u_gate.time_prev);
    assert (u_gold.time_next == u_gate.time_next);
    assert (u_gold.freq_prev == u_gate.freq_prev);
    assert (u_gold.freq_next == u_gate.freq_next);
    assert (u_gold.cell_sum == u_gate.cell_sum);
    assert (u_gold.cell_count == u_gate.cell_count);
    if (pm_mode) begin
      assert (u_gold.cell_early_larger == u_gate.cell_early_larger);
    end
    if (!pm_mode || (pm_run && u_gold.u_det.peak_valid)) begin
      assert (u_gold.peak_re == u_gate.peak_re);
      assert (u_gold.peak_im == u_gate.peak_im);
      assert (u_gold.chip_hyp == u_gate.chip_hyp);
      assert (u_gold.chip_centre == u_gate.chip_centre);
      assert (u_gold.chip_early == u_gate.chip_early);
      assert (u_gold.chip_late == u_gate.chip_late);
    end
  end

endmodule
