// Magnitude stage and detector as the unit wires them, one side each
module bdg_acq_flag_side #(
    parameter bit MUTANT   = 1'b0,
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W   = 18,
    parameter int HYP_W    = 11,
    parameter int MAG_W    = 2 * RAIL_W,
    parameter int SUM_W    = MAG_W + 21,
    parameter int CELLS_W  = 22
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       pm_mode,
    input  logic        [         3:0] fft_log2,
    input  logic        [         9:0] bin_limit,
    input  logic                       in_valid,
    input  logic        [2*RAIL_W-1:0] in_data,
    input  logic                       finish,
    output logic                       cell_valid,
    output logic                       cell_end,
    output logic        [MAX_LOG2-1:0] cell_bin,
    output logic                       cell_searched,
    output logic        [   MAG_W-1:0] cell_mag,
    output logic        [2*RAIL_W-1:0] cell_data,
    output logic        [2*RAIL_W-1:0] cell_data_late,
    output logic                       cell_early_larger,
    output logic                       mag_busy,
    output logic                       done,
    output logic                       peak_busy,
    output logic        [   MAG_W-1:0] peak_mag,
    output logic        [   HYP_W-1:0] peak_hyp,
    output logic        [MAX_LOG2-1:0] peak_bin,
    output logic signed [  RAIL_W-1:0] peak_re,
    output logic signed [  RAIL_W-1:0] peak_im,
    output logic        [   MAG_W-1:0] time_prev,
    output logic        [   MAG_W-1:0] time_next,
    output logic        [   MAG_W-1:0] freq_prev,
    output logic        [   MAG_W-1:0] freq_next,
    output logic        [   SUM_W-1:0] cell_sum,
    output logic        [ CELLS_W-1:0] cell_count,
    output logic        [   HYP_W-1:0] chip_hyp,
    output logic        [2*RAIL_W-1:0] chip_centre,
    output logic        [2*RAIL_W-1:0] chip_early,
    output logic        [2*RAIL_W-1:0] chip_late
);

  // Both branches share one block name, so the miter reaches either
  // stage by the same path
  if (MUTANT) begin : g_mag
    bdg_acq_mag_gate #(
        .MAX_LOG2(MAX_LOG2),
        .RAIL_W  (RAIL_W),
        .MAG_W   (MAG_W)
    ) u_mag (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (clear),
        .pm_mode          (pm_mode),
        .fft_log2         (fft_log2),
        .bin_limit        (bin_limit),
        .in_valid         (in_valid),
        .in_data          (in_data),
        .cell_valid       (cell_valid),
        .cell_end         (cell_end),
        .cell_bin         (cell_bin),
        .cell_searched    (cell_searched),
        .cell_mag         (cell_mag),
        .cell_data        (cell_data),
        .cell_data_late   (cell_data_late),
        .cell_early_larger(cell_early_larger),
        .busy             (mag_busy)
    );
  end else begin : g_mag
    bdg_acq_mag #(
        .MAX_LOG2(MAX_LOG2),
        .RAIL_W  (RAIL_W),
        .MAG_W   (MAG_W)
    ) u_mag (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (clear),
        .pm_mode          (pm_mode),
        .fft_log2         (fft_log2),
        .bin_limit        (bin_limit),
        .in_valid         (in_valid),
        .in_data          (in_data),
        .cell_valid       (cell_valid),
        .cell_end         (cell_end),
        .cell_bin         (cell_bin),
        .cell_searched    (cell_searched),
        .cell_mag         (cell_mag),
        .cell_data        (cell_data),
        .cell_data_late   (cell_data_late),
        .cell_early_larger(cell_early_larger),
        .busy             (mag_busy)
    );
  end

  bdg_acq_det #(
      .MAX_LOG2(MAX_LOG2),
      .RAIL_W  (RAIL_W),
      .HYP_W   (HYP_W),
      .MAG_W   (MAG_W),
      .SUM_W   (SUM_W),
      .CELLS_W (CELLS_W)
  ) u_det (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .fft_log2         (fft_log2),
      .bin_limit        (bin_limit),
      .pm_mode          (pm_mode),
      .cell_valid       (cell_valid),
      .cell_end         (cell_end),
      .cell_bin         (cell_bin),
      .cell_searched    (cell_searched),
      .cell_mag         (cell_mag),
      .cell_data        (cell_data),
      .cell_data_late   (cell_data_late),
      .cell_early_larger(cell_early_larger),
      .finish           (finish),
      .done             (done),
      .busy             (peak_busy),
      .peak_mag         (peak_mag),
      .peak_hyp         (peak_hyp),
      .peak_bin         (peak_bin),
      .peak_re          (peak_re),
      .peak_im          (peak_im),
      .time_prev        (time_prev),
      .time_next        (time_next),
      .freq_prev        (freq_prev),
      .freq_next        (freq_next),
      .cell_sum         (cell_sum),
      .cell_count       (cell_count),
      .chip_hyp         (chip_hyp),
      .chip_centre      (chip_centre),
      .chip_early       (chip_early),
      .chip_late        (chip_late)
  );

endmodule
