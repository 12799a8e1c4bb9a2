// Single-pass peak detector over the FFT cells of one job. Each frame (one
// hypothesis) is written into a three-frame magnitude buffer while its
// largest searched cell is tracked. After a frame ends its candidate reads
// its timing neighbour in the previous frame and its two frequency neighbours
// in its own frame, then captures the next frame's cell in its bin as that
// streams past. A complete candidate replaces the global peak only when it
// is strictly larger, so the first of equal cells wins. In PM mode the cells
// are pair cells, and each also carries its two FFT values and the value
// one hypothesis out on either side, for the chip timing.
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
    input  logic                       pm_mode,
    input  logic                       cell_valid,
    input  logic                       cell_end,
    input  logic        [MAX_LOG2-1:0] cell_bin,
    input  logic                       cell_searched,
    input  logic        [   MAG_W-1:0] cell_mag,
    input  logic        [2*RAIL_W-1:0] cell_data,
    input  logic        [2*RAIL_W-1:0] cell_data_late,
    input  logic                       cell_early_larger,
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
    output logic        [ CELLS_W-1:0] cell_count,
    output logic        [   HYP_W-1:0] chip_hyp,
    output logic        [2*RAIL_W-1:0] chip_centre,
    output logic        [2*RAIL_W-1:0] chip_early,
    output logic        [2*RAIL_W-1:0] chip_late
);

  localparam int BIN_W = MAX_LOG2;
  localparam int PART_W = MAG_W / 2;
  localparam int HI_W = SUM_W - MAG_W;
  localparam int WORD_W = 2 * RAIL_W;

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
    logic [WORD_W-1:0]        late;
    logic                     early_larger;
    logic [WORD_W-1:0]        outer_early;
    logic [WORD_W-1:0]        outer_late;
  } cell_t;

  logic [BIN_W-1:0] size_mask;
  assign size_mask = ~({BIN_W{1'b1}} << fft_log2);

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

  // Frame bookkeeping
  logic [HYP_W-1:0] hyp;
  logic [      1:0] buffer;
  logic [      1:0] buffer_prev;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      hyp         <= '0;
      buffer      <= 2'd0;
      buffer_prev <= 2'd2;
    end else if (cell_valid && cell_end) begin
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

  assign add_cell = cell_valid && cell_searched;
  assign sum_lo_next = (PART_W + 1)'(sum_lo) + (PART_W + 1)'(cell_mag[PART_W-1:0]);
  assign sum_mid_next = (PART_W + 1)'(sum_mid)
      + (PART_W + 1)'(add_cell ? cell_mag[MAG_W-1:PART_W] : '0) + (PART_W + 1)'(carry_lo);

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

  // Magnitude buffer, three frames, with the early value of a pair cell
  localparam int BUF_DEPTH = 3 << MAX_LOG2;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);

  logic                  rd_en;
  logic [BUF_ADDR_W-1:0] rd_addr;
  logic [     MAG_W-1:0] rd_data;
  logic [    WORD_W-1:0] rd_early;

  bdg_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(WORD_W + MAG_W)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data({rd_early, rd_data}),
      .wr_en  (cell_valid),
      .wr_addr(BUF_ADDR_W'({buffer, cell_bin})),
      .wr_data({cell_data, cell_mag})
  );

  // Frame maximum
  logic  frame_max_valid;
  cell_t frame_max;
  logic  take_cell;
  cell_t here;

  assign take_cell = cell_valid && cell_searched && (!frame_max_valid || cell_mag > frame_max.mag);
  always_comb begin
    here              = '0;
    here.mag          = cell_mag;
    here.hyp          = hyp;
    here.bin          = cell_bin;
    here.re           = $signed(cell_data[RAIL_W-1:0]);
    here.im           = $signed(cell_data[2*RAIL_W-1:RAIL_W]);
    here.late         = cell_data_late;
    here.early_larger = cell_early_larger;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      frame_max_valid <= 1'b0;
    end else if (cell_valid && cell_end) begin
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

  assign new_cell = take_cell ? here : frame_max;
  assign lower_bin = (wait_cell.bin - 1'b1) & size_mask;
  assign upper_bin = (wait_cell.bin + 1'b1) & size_mask;
  assign lower_ok = searched(lower_bin, fft_log2, bin_limit);
  assign upper_ok = searched(upper_bin, fft_log2, bin_limit);
  assign capture   = wait_valid && cell_valid && (cell_bin == wait_cell.bin) && (hyp == wait_cell.hyp + 1'b1);

  always_comb begin
    wait_final = wait_cell;
    if (capture) begin
      wait_final.time_next  = cell_mag;
      wait_final.outer_late = cell_data_late;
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
  assign merge = (cell_valid && cell_end && wait_valid) || (final_merge && wait_valid);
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
      if (cell_valid && cell_end) begin
        wait_valid <= 1'b1;
        read_state <= READ_TIME;
      end else if (final_merge) begin
        wait_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_valid && cell_end) begin
      wait_cell        <= new_cell;
      wait_buffer      <= buffer;
      wait_buffer_prev <= buffer_prev;
    end else begin
      if (capture) begin
        wait_cell.time_next  <= cell_mag;
        wait_cell.outer_late <= cell_data_late;
      end
      if (read_pending) begin
        case (read_slot)
          2'd0: begin
            wait_cell.time_prev   <= rd_data;
            wait_cell.outer_early <= rd_early;
          end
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
  assign busy = (read_state != READ_IDLE) || read_tail;

  assign peak_mag = peak.mag;
  assign peak_hyp = peak.hyp;
  assign peak_bin = peak.bin;
  // PM peak value and chip timing cells, around the larger cell of the pair
  logic [WORD_W-1:0] peak_early;
  logic              centre_late;

  assign peak_early  = {peak.im, peak.re};
  assign centre_late = pm_mode && !peak.early_larger;
  assign peak_re     = centre_late ? $signed(peak.late[RAIL_W-1:0]) : peak.re;
  assign peak_im     = centre_late ? $signed(peak.late[WORD_W-1:RAIL_W]) : peak.im;
  assign chip_hyp    = peak.hyp + HYP_W'(centre_late);
  assign chip_centre = centre_late ? peak.late : peak_early;
  assign chip_early  = centre_late ? peak_early : peak.outer_early;
  assign chip_late   = centre_late ? peak.outer_late : peak.late;
  assign time_prev   = peak.time_prev;
  assign time_next   = peak.time_next;
  assign freq_prev   = peak.freq_prev;
  assign freq_next   = peak.freq_next;

endmodule
