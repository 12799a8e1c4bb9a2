// Single-pass peak detector over the FFT cells of one job. Each frame (one
// hypothesis) is written into a three-frame magnitude buffer while its
// largest searched cell is tracked. After a frame ends its candidate reads
// its timing neighbour in the previous frame and its two frequency neighbours
// in its own frame, then captures the next frame's cell in its bin as that
// streams past. A complete candidate replaces the global peak only when it
// is strictly larger, so the first of equal cells wins.
module bdg_acq_det #(
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W = 18,
    parameter int HYP_W = 11,
    parameter int MAG_W = 2 * RAIL_W,
    parameter int SUM_W = MAG_W + 21,
    parameter int CELLS_W = 22
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic        [         3:0] fft_log2,
    input  logic        [         9:0] bin_limit,
    input  logic                       in_valid,
    input  logic        [2*RAIL_W-1:0] in_data,
    input  logic                       finish,
    output logic                       done,
    output logic                       busy,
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
    output logic        [ CELLS_W-1:0] cell_count
);

  localparam int BIN_W = MAX_LOG2;
  localparam int PART_W = MAG_W / 2;
  localparam int HI_W = SUM_W - MAG_W;

  typedef struct packed {
    logic [MAG_W-1:0]         mag;
    logic [HYP_W-1:0]         hyp;
    logic [BIN_W-1:0]         bin;
    logic signed [RAIL_W-1:0] re;
    logic signed [RAIL_W-1:0] im;
    logic [MAG_W-1:0]         time_prev;
    logic [MAG_W-1:0]         time_next;
    logic [MAG_W-1:0]         freq_prev;
    logic [MAG_W-1:0]         freq_next;
  } cell_t;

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
  logic        [   BIN_W-1:0] pos;
  logic                       v1;
  logic        [   BIN_W-1:0] bin1;
  logic                       end1;
  logic        [2*RAIL_W-1:0] data1;
  logic        [   MAG_W-1:0] square_re;
  logic        [   MAG_W-1:0] square_im;
  logic signed [ SPLIT_W-1:0] cross_re;
  logic signed [ SPLIT_W-1:0] cross_im;
  logic signed [  RAIL_W-1:0] in_re;
  logic signed [  RAIL_W-1:0] in_im;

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
  logic                       v2;
  logic        [   BIN_W-1:0] bin2;
  logic                       end2;
  logic        [2*RAIL_W-1:0] data2;
  logic        [   MAG_W-1:0] square_sum;
  logic signed [   SPLIT_W:0] cross_sum;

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
  logic                v3;
  logic [   BIN_W-1:0] bin3;
  logic                end3;
  logic                in_limit3;
  logic [2*RAIL_W-1:0] data3;
  logic [   MAG_W-1:0] mag3;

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

  // Frame bookkeeping
  logic [HYP_W-1:0] hyp;
  logic [      1:0] buffer;
  logic [      1:0] buffer_prev;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hyp         <= '0;
      buffer      <= 2'd0;
      buffer_prev <= 2'd2;
    end else if (v3 && end3) begin
      hyp         <= hyp + 1'b1;
      buffer      <= (buffer == 2'd2) ? 2'd0 : buffer + 2'd1;
      buffer_prev <= buffer;
    end
  end

  // Cell sum in three parts, each carry entering the next part a clock late,
  // so the sum is complete two clocks after the last cell
  logic [PART_W-1:0] sum_lo;
  logic [PART_W-1:0] sum_mid;
  logic [  HI_W-1:0] sum_hi;
  logic              carry_lo;
  logic              carry_mid;
  logic              add_cell;
  logic [  PART_W:0] sum_lo_next;
  logic [  PART_W:0] sum_mid_next;

  assign add_cell = v3 && in_limit3;
  assign sum_lo_next = (PART_W + 1)'(sum_lo) + (PART_W + 1)'(mag3[PART_W-1:0]);
  assign sum_mid_next = (PART_W + 1)'(sum_mid)
      + (PART_W + 1)'(add_cell ? mag3[MAG_W-1:PART_W] : '0) + (PART_W + 1)'(carry_lo);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_lo     <= '0;
      sum_mid    <= '0;
      sum_hi     <= '0;
      carry_lo   <= 1'b0;
      carry_mid  <= 1'b0;
      cell_count <= '0;
    end else begin
      sum_mid   <= sum_mid_next[PART_W-1:0];
      carry_mid <= sum_mid_next[PART_W];
      sum_hi    <= sum_hi + HI_W'(carry_mid);
      if (add_cell) begin
        sum_lo     <= sum_lo_next[PART_W-1:0];
        carry_lo   <= sum_lo_next[PART_W];
        cell_count <= cell_count + 1'b1;
      end else begin
        carry_lo <= 1'b0;
      end
    end
  end

  assign cell_sum = {sum_hi, sum_mid, sum_lo};

  // Magnitude buffer, three frames
  localparam int BUF_DEPTH = 3 << MAX_LOG2;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);

  logic                  rd_en;
  logic [BUF_ADDR_W-1:0] rd_addr;
  logic [     MAG_W-1:0] rd_data;

  bdg_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(MAG_W)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (v3),
      .wr_addr(BUF_ADDR_W'({buffer, bin3})),
      .wr_data(mag3)
  );

  // Frame maximum
  logic  frame_max_valid;
  cell_t frame_max;
  logic  take_cell;
  cell_t here;

  assign take_cell = v3 && in_limit3 && (!frame_max_valid || mag3 > frame_max.mag);
  always_comb begin
    here     = '0;
    here.mag = mag3;
    here.hyp = hyp;
    here.bin = bin3;
    here.re  = $signed(data3[RAIL_W-1:0]);
    here.im  = $signed(data3[2*RAIL_W-1:RAIL_W]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      frame_max_valid <= 1'b0;
    end else if (v3 && end3) begin
      frame_max_valid <= 1'b0;
    end else if (take_cell) begin
      frame_max_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_cell) begin
      frame_max <= here;
    end
  end

  // Waiting candidate and neighbour reads
  typedef enum logic [2:0] {
    READ_IDLE,
    READ_TIME,
    READ_LOWER,
    READ_UPPER,
    READ_LAST
  } read_state_e;

  read_state_e             read_state;
  logic                    wait_valid;
  cell_t                   wait_cell;
  cell_t                   wait_final;
  cell_t                   new_cell;
  logic        [      1:0] wait_buffer;
  logic        [      1:0] wait_buffer_prev;
  logic                    capture;
  logic                    lower_ok;
  logic                    upper_ok;
  logic        [BIN_W-1:0] lower_bin;
  logic        [BIN_W-1:0] upper_bin;
  logic        [      1:0] read_slot;
  logic                    read_pending;
  logic                    read_tail;

  assign new_cell  = take_cell ? here : frame_max;
  assign lower_bin = (wait_cell.bin - 1'b1) & size_mask;
  assign upper_bin = (wait_cell.bin + 1'b1) & size_mask;
  assign lower_ok  = searched(lower_bin, fft_log2, bin_limit);
  assign upper_ok  = searched(upper_bin, fft_log2, bin_limit);
  assign capture   = wait_valid && v3 && (bin3 == wait_cell.bin) && (hyp == wait_cell.hyp + 1'b1);

  always_comb begin
    wait_final = wait_cell;
    if (capture) begin
      wait_final.time_next = mag3;
    end
  end

  always_comb begin
    rd_en   = 1'b0;
    rd_addr = '0;
    case (read_state)
      READ_TIME: begin
        rd_en   = wait_cell.hyp != '0;
        rd_addr = BUF_ADDR_W'({wait_buffer_prev, wait_cell.bin});
      end
      READ_LOWER: begin
        rd_en   = lower_ok;
        rd_addr = BUF_ADDR_W'({wait_buffer, lower_bin});
      end
      READ_UPPER: begin
        rd_en   = upper_ok;
        rd_addr = BUF_ADDR_W'({wait_buffer, upper_bin});
      end
      default: ;
    endcase
  end

  // Global peak
  logic  peak_valid;
  cell_t peak;
  logic  merge;
  cell_t merge_cell;
  logic  final_merge;

  typedef enum logic [1:0] {
    END_IDLE,
    END_WAIT,
    END_DONE
  } end_state_e;

  end_state_e end_state;

  assign final_merge = (end_state == END_WAIT) && (read_state == READ_IDLE) && !read_pending;
  assign merge = (v3 && end3 && wait_valid) || (final_merge && wait_valid);
  assign merge_cell = wait_final;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_state   <= READ_IDLE;
      wait_valid   <= 1'b0;
      read_pending <= 1'b0;
      read_tail    <= 1'b0;
      read_slot    <= '0;
    end else begin
      read_pending <= 1'b0;
      read_tail    <= read_state == READ_UPPER;
      case (read_state)
        READ_TIME: begin
          read_state   <= READ_LOWER;
          read_pending <= rd_en;
          read_slot    <= 2'd0;
        end
        READ_LOWER: begin
          read_state   <= READ_UPPER;
          read_pending <= rd_en;
          read_slot    <= 2'd1;
        end
        READ_UPPER: begin
          read_state   <= READ_IDLE;
          read_pending <= rd_en;
          read_slot    <= 2'd2;
        end
        default: ;
      endcase
      if (v3 && end3) begin
        wait_valid <= 1'b1;
        read_state <= READ_TIME;
      end else if (final_merge) begin
        wait_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (v3 && end3) begin
      wait_cell        <= new_cell;
      wait_buffer      <= buffer;
      wait_buffer_prev <= buffer_prev;
    end else begin
      if (capture) begin
        wait_cell.time_next <= mag3;
      end
      if (read_pending) begin
        case (read_slot)
          2'd0: wait_cell.time_prev <= rd_data;
          2'd1: wait_cell.freq_prev <= rd_data;
          default: wait_cell.freq_next <= rd_data;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      peak_valid <= 1'b0;
    end else if (merge && (!peak_valid || merge_cell.mag > peak.mag)) begin
      peak_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (merge && (!peak_valid || merge_cell.mag > peak.mag)) begin
      peak <= merge_cell;
    end
  end

  // End of job: merge the last candidate once its reads are back
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      end_state <= END_IDLE;
    end else begin
      case (end_state)
        END_IDLE: if (finish) end_state <= END_WAIT;
        END_WAIT: if (final_merge) end_state <= END_DONE;
        default:  ;
      endcase
    end
  end

  assign done = end_state == END_DONE;
  // Busy covers the last read slot even when that read is skipped, so the
  // pass length does not depend on where the frame's peak lies.
  assign busy = v1 || v2 || v3 || (read_state != READ_IDLE) || read_tail;

  assign peak_mag = peak.mag;
  assign peak_hyp = peak.hyp;
  assign peak_bin = peak.bin;
  assign peak_re = peak.re;
  assign peak_im = peak.im;
  assign time_prev = peak.time_prev;
  assign time_next = peak.time_next;
  assign freq_prev = peak.freq_prev;
  assign freq_next = peak.freq_next;

endmodule
