// Cell magnitudes for the detector. The FFT output is numbered by bin and
// squared exactly in three stages. In PM mode a fourth stage adds each cell
// to the same bin of the previous hypothesis, held in a one-frame buffer that
// lives across passes, and hands on pair cells, one frame behind.
module bdg_acq_mag #(
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W = 18,
    parameter int MAG_W = 2 * RAIL_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                pm_mode,
    input  logic [         3:0] fft_log2,
    input  logic [         9:0] bin_limit,
    input  logic                in_valid,
    input  logic [2*RAIL_W-1:0] in_data,
    output logic                cell_valid,
    output logic                cell_end,
    output logic [MAX_LOG2-1:0] cell_bin,
    output logic                cell_searched,
    output logic [   MAG_W-1:0] cell_mag,
    output logic [2*RAIL_W-1:0] cell_data,
    output logic [2*RAIL_W-1:0] cell_data_late,
    output logic                cell_early_larger,
    output logic                busy
);

  localparam int BIN_W = MAX_LOG2;
  localparam int WORD_W = 2 * RAIL_W;

  logic [BIN_W-1:0] size_mask;
  assign size_mask = ~({BIN_W{1'b1}} << fft_log2);

  function automatic logic [BIN_W-1:0] bit_reverse(input logic [BIN_W-1:0] value,
                                                   input logic [3:0] width);
    logic [BIN_W-1:0] reversed;
    for (int i = 0; i < BIN_W; i++) begin
      reversed[i] = value[BIN_W-1-i];
    end
    return reversed >> (4'(BIN_W) - width);
  endfunction

  // Searched bin test: |signed bin| <= limit, with the top half negative
  function automatic logic searched(input logic [BIN_W-1:0] bin, input logic [3:0] width,
                                    input logic [9:0] limit);
    logic [BIN_W:0] size;
    logic [BIN_W:0] magnitude;
    size = (BIN_W + 1)'(1) << width;
    if ((BIN_W + 1)'(bin) < (size >> 1)) begin
      magnitude = (BIN_W + 1)'(bin);
    end else begin
      magnitude = size - (BIN_W + 1)'(bin);
    end
    return 32'(magnitude) <= 32'(limit);
  endfunction

  // A rail x = h 2^9 + l (h signed, l unsigned) has x^2 = h^2 2^18 + l^2 +
  // h l 2^10. The two squares do not overlap and are simply placed side by
  // side. Stage 2 adds the rails' squares and their cross products apart and
  // stage 3 joins them, so every clock holds one two-word sum at most.
  localparam int HALF_RAIL_W = RAIL_W / 2;
  localparam int SPLIT_W = RAIL_W;

  function automatic logic [MAG_W-1:0] split_squares(input logic signed [RAIL_W-1:0] value);
    logic signed [HALF_RAIL_W-1:0] high;
    logic        [HALF_RAIL_W-1:0] low;
    logic        [     RAIL_W-1:0] high_square;
    logic        [     RAIL_W-1:0] low_square;
    high = value[RAIL_W-1:HALF_RAIL_W];
    low = value[HALF_RAIL_W-1:0];
    high_square = high * high;
    low_square = low * low;
    return {high_square, low_square};
  endfunction

  function automatic logic signed [SPLIT_W-1:0] cross_product(
      input logic signed [RAIL_W-1:0] value);
    logic signed [HALF_RAIL_W-1:0] high;
    logic        [HALF_RAIL_W-1:0] low;
    high = value[RAIL_W-1:HALF_RAIL_W];
    low  = value[HALF_RAIL_W-1:0];
    return high * $signed({1'b0, low});
  endfunction

  // Stage 1: frame position and squares
  logic        [  BIN_W-1:0] pos;
  logic                      v1;
  logic        [  BIN_W-1:0] bin1;
  logic                      end1;
  logic        [ WORD_W-1:0] data1;
  logic        [  MAG_W-1:0] square_re;
  logic        [  MAG_W-1:0] square_im;
  logic signed [SPLIT_W-1:0] cross_re;
  logic signed [SPLIT_W-1:0] cross_im;
  logic signed [ RAIL_W-1:0] in_re;
  logic signed [ RAIL_W-1:0] in_im;

  assign in_re = $signed(in_data[RAIL_W-1:0]);
  assign in_im = $signed(in_data[2*RAIL_W-1:RAIL_W]);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pos <= '0;
      v1  <= 1'b0;
    end else begin
      v1 <= in_valid;
      if (in_valid) begin
        pos <= (pos & size_mask) == size_mask ? '0 : pos + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      bin1      <= bit_reverse(pos, fft_log2);
      end1      <= (pos & size_mask) == size_mask;
      data1     <= in_data;
      square_re <= split_squares(in_re);
      square_im <= split_squares(in_im);
      cross_re  <= cross_product(in_re);
      cross_im  <= cross_product(in_im);
    end
  end

  // Stage 2: the squares and the cross products summed over both rails
  logic                     v2;
  logic        [ BIN_W-1:0] bin2;
  logic                     end2;
  logic        [WORD_W-1:0] data2;
  logic        [ MAG_W-1:0] square_sum;
  logic signed [ SPLIT_W:0] cross_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      v2 <= 1'b0;
    end else begin
      v2 <= v1;
    end
  end

  always_ff @(posedge clk) begin
    if (v1) begin
      bin2       <= bin1;
      end2       <= end1;
      data2      <= data1;
      square_sum <= square_re + square_im;
      cross_sum  <= (SPLIT_W + 1)'(cross_re) + (SPLIT_W + 1)'(cross_im);
    end
  end

  // Stage 3: magnitude and searched flag
  logic              v3;
  logic [ BIN_W-1:0] bin3;
  logic              end3;
  logic              in_limit3;
  logic [WORD_W-1:0] data3;
  logic [ MAG_W-1:0] mag3;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      v3 <= 1'b0;
    end else begin
      v3 <= v2;
    end
  end

  always_ff @(posedge clk) begin
    if (v2) begin
      bin3      <= bin2;
      end3      <= end2;
      in_limit3 <= searched(bin2, fft_log2, bin_limit);
      data3     <= data2;
      mag3      <= square_sum + (MAG_W'(cross_sum) << (HALF_RAIL_W + 1));
    end
  end

  // Previous hypothesis, PM mode only. Each bin is read a clock before the
  // same bin of the new hypothesis overwrites it.
  localparam int HOLD_W = MAG_W + WORD_W;

  logic              have_early;
  logic [HOLD_W-1:0] hold_rdata;
  logic [ MAG_W-1:0] early_mag;
  logic [WORD_W-1:0] early_data;

  bdg_ram_1r1w #(
      .DEPTH(1 << MAX_LOG2),
      .WIDTH(HOLD_W)
  ) u_hold (
      .clk    (clk),
      .rd_en  (pm_mode && v2),
      .rd_addr(bin2),
      .rd_data(hold_rdata),
      .wr_en  (pm_mode && v3),
      .wr_addr(bin3),
      .wr_data({data3, mag3})
  );

  assign early_mag  = hold_rdata[MAG_W-1:0];
  assign early_data = hold_rdata[HOLD_W-1:MAG_W];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      have_early <= 1'b0;
    end else if (v3 && end3) begin
      have_early <= 1'b1;
    end
  end

  // Stage 4: pair cell of the previous hypothesis and this one
  logic              v4;
  logic [ BIN_W-1:0] bin4;
  logic              end4;
  logic              in_limit4;
  logic [ MAG_W-1:0] mag4;
  logic [WORD_W-1:0] data4;
  logic [WORD_W-1:0] data4_late;
  logic              early_larger4;
  logic [   MAG_W:0] pair_sum;

  assign pair_sum = (MAG_W + 1)'(early_mag) + (MAG_W + 1)'(mag3);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      v4 <= 1'b0;
    end else begin
      v4 <= pm_mode && v3 && have_early;
    end
  end

  always_ff @(posedge clk) begin
    if (v3) begin
      bin4          <= bin3;
      end4          <= end3;
      in_limit4     <= in_limit3;
      mag4          <= pair_sum[MAG_W] ? '1 : pair_sum[MAG_W-1:0];
      data4         <= early_data;
      data4_late    <= data3;
      early_larger4 <= early_mag >= mag3;
    end
  end

  // Outputs
  always_comb begin
    if (pm_mode) begin
      cell_valid        = v4;
      cell_end          = end4;
      cell_bin          = bin4;
      cell_searched     = in_limit4;
      cell_mag          = mag4;
      cell_data         = data4;
      cell_data_late    = data4_late;
      cell_early_larger = early_larger4;
    end else begin
      cell_valid        = v3;
      cell_end          = end3;
      cell_bin          = bin3;
      cell_searched     = in_limit3;
      cell_mag          = mag3;
      cell_data         = data3;
      cell_data_late    = data3;
      cell_early_larger = 1'b1;
    end
  end

  assign busy = v1 || v2 || v3 || v4;

endmodule
