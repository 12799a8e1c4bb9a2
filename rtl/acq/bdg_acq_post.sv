// End-of-job arithmetic: neighbourhood sum, CFAR test, parabolic fractions,
// frequency, time tag, amplitude and phase. Everything is sequential, since
// it runs once per burst, and no add in one clock is wider than 40 bits. In
// PM mode the position comes from the chip timing unit instead of the timing
// parabola, and it is ready before the divisions are.
module bdg_acq_post #(
    parameter int MAX_LOG2 = 10,
    parameter int RAIL_W = 18,
    parameter int HYP_W = 11,
    parameter int MAG_W = 2 * RAIL_W,
    parameter int SUM_W = MAG_W + 21,
    parameter int CELLS_W = 22
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic                       pm_mode,
    input  logic        [         3:0] fft_log2,
    input  logic        [        15:0] cfar_alpha,
    input  logic        [        31:0] freq_scale,
    input  logic        [        31:0] sample_period,
    input  logic        [        63:0] win_time,
    input  logic        [   MAG_W-1:0] peak_mag,
    input  logic        [   HYP_W-1:0] peak_hyp,
    input  logic        [MAX_LOG2-1:0] peak_bin,
    input  logic signed [  RAIL_W-1:0] peak_re,
    input  logic signed [  RAIL_W-1:0] peak_im,
    input  logic        [   MAG_W-1:0] time_prev,
    input  logic        [   MAG_W-1:0] time_next,
    input  logic        [   MAG_W-1:0] freq_prev,
    input  logic        [   MAG_W-1:0] freq_next,
    input  logic        [   SUM_W-1:0] cell_sum,
    input  logic        [ CELLS_W-1:0] cell_count,
    input  logic        [   HYP_W-1:0] chip_hyp,
    input  logic        [2*RAIL_W-1:0] chip_centre,
    input  logic        [2*RAIL_W-1:0] chip_early,
    input  logic        [2*RAIL_W-1:0] chip_late,
    output logic                       done,
    output logic                       detect,
    output logic        [        16:0] index,
    output logic        [         7:0] index_frac,
    output logic        [        31:0] freq,
    output logic        [        15:0] phase,
    output logic        [        15:0] amplitude,
    output logic        [        31:0] peak,
    output logic        [        31:0] noise,
    output logic        [        63:0] arrival_time
);

  localparam int NUM_W = MAG_W + 1;
  localparam int DEN_W = MAG_W + 3;
  localparam int QUO_W = MAG_W + 8;
  // A fraction quotient is at most 128, because y0 is at least either
  // neighbour, so its division only forms the low nine bits
  localparam int FRAC_QUO_W = 9;
  localparam int E_W = MAG_W + 3;
  localparam int POS_W = HYP_W + 8;
  localparam int FBIN_W = 40;
  localparam int LEFT_W = CELLS_W + MAG_W + 8;
  localparam int RIGHT_W = 16 + SUM_W;
  localparam int SPLIT = 37;

  typedef enum logic [3:0] {
    POST_IDLE,
    POST_PREP1,
    POST_PREP2,
    POST_LAUNCH,
    POST_NOISE,
    POST_FRACTION,
    POST_SCALE,
    POST_WAIT,
    POST_TIME_LO,
    POST_TIME_HI,
    POST_DONE
  } post_state_e;

  post_state_e state;

  // Neighbourhood terms, each formed in two halves: the low half in the
  // start clock, when the detector's peak is already final, and the high half
  // with the low half's carry in the next clock
  localparam int LOW_W = 20;
  localparam int INNER_W = DEN_W - 1;

  logic        [  LOW_W:0] num_t_low;
  logic        [  LOW_W:0] num_f_low;
  logic        [LOW_W+1:0] den_t_low;
  logic        [LOW_W+1:0] den_f_low;
  logic        [LOW_W+2:0] hood_low;
  logic signed [NUM_W-1:0] num_t;
  logic signed [NUM_W-1:0] num_f;
  logic        [DEN_W-1:0] den_t;
  logic        [DEN_W-1:0] den_f;
  logic        [  E_W-1:0] hood;
  logic        [     32:0] low_diff;
  logic        [SUM_W-1:0] residual;
  logic        [MAG_W-1:0] abs_t;
  logic        [MAG_W-1:0] abs_f;

  // y+ - y-
  function automatic logic [LOW_W:0] diff_low(input logic [LOW_W-1:0] plus,
                                              input logic [LOW_W-1:0] minus);
    return {1'b0, plus} - {1'b0, minus};
  endfunction

  function automatic logic [NUM_W-1:0] diff_high(input logic [MAG_W-LOW_W-1:0] plus,
                                                 input logic [MAG_W-LOW_W-1:0] minus,
                                                 input logic [LOW_W:0] low);
    logic [NUM_W-LOW_W-1:0] high;
    high = (NUM_W - LOW_W)'(plus) - (NUM_W - LOW_W)'(minus) - (NUM_W - LOW_W)'(low[LOW_W]);
    return {high, low[LOW_W-1:0]};
  endfunction

  // 2 (2 y0 - y- - y+)
  function automatic logic [LOW_W+1:0] curve_low(
      input logic [LOW_W-2:0] centre, input logic [LOW_W-1:0] minus, input logic [LOW_W-1:0] plus);
    return (LOW_W + 2)'({centre, 1'b0}) - (LOW_W + 2)'(minus) - (LOW_W + 2)'(plus);
  endfunction

  function automatic logic [DEN_W-1:0] curve_high(
      input logic [MAG_W-LOW_W:0] centre, input logic [MAG_W-LOW_W-1:0] minus,
      input logic [MAG_W-LOW_W-1:0] plus, input logic [LOW_W+1:0] low);
    logic [INNER_W-LOW_W-1:0] high;
    high = (INNER_W - LOW_W)'(centre) - (INNER_W - LOW_W)'(minus) - (INNER_W - LOW_W)'(plus)
        + {{(INNER_W - LOW_W - 2) {low[LOW_W+1]}}, low[LOW_W+1:LOW_W]};
    return {high, low[LOW_W-1:0], 1'b0};
  endfunction

  always_ff @(posedge clk) begin
    if (start) begin
      num_t_low <= diff_low(time_next[LOW_W-1:0], time_prev[LOW_W-1:0]);
      num_f_low <= diff_low(freq_next[LOW_W-1:0], freq_prev[LOW_W-1:0]);
      den_t_low <= curve_low(peak_mag[LOW_W-2:0], time_prev[LOW_W-1:0], time_next[LOW_W-1:0]);
      den_f_low <= curve_low(peak_mag[LOW_W-2:0], freq_prev[LOW_W-1:0], freq_next[LOW_W-1:0]);
      hood_low <= (LOW_W + 3)'(peak_mag[LOW_W-1:0]) + (LOW_W + 3)'(time_prev[LOW_W-1:0])
          + (LOW_W + 3)'(time_next[LOW_W-1:0]) + (LOW_W + 3)'(freq_prev[LOW_W-1:0])
          + (LOW_W + 3)'(freq_next[LOW_W-1:0]);
    end
    case (state)
      POST_PREP1: begin
        num_t <= diff_high(time_next[MAG_W-1:LOW_W], time_prev[MAG_W-1:LOW_W], num_t_low);
        num_f <= diff_high(freq_next[MAG_W-1:LOW_W], freq_prev[MAG_W-1:LOW_W], num_f_low);
        den_t <= curve_high(
            peak_mag[MAG_W-1:LOW_W-1], time_prev[MAG_W-1:LOW_W], time_next[MAG_W-1:LOW_W], den_t_low
        );
        den_f <= curve_high(
            peak_mag[MAG_W-1:LOW_W-1], freq_prev[MAG_W-1:LOW_W], freq_next[MAG_W-1:LOW_W], den_f_low
        );
        hood <= {
          (E_W - LOW_W)'(peak_mag >> LOW_W) + (E_W - LOW_W)'(time_prev >> LOW_W)
              + (E_W - LOW_W)'(time_next >> LOW_W) + (E_W - LOW_W)'(freq_prev >> LOW_W)
              + (E_W - LOW_W)'(freq_next >> LOW_W) + (E_W - LOW_W)'(hood_low[LOW_W+2:LOW_W]),
          hood_low[LOW_W-1:0]
        };
      end
      POST_PREP2: begin
        abs_t <= MAG_W'(num_t < 0 ? -num_t : num_t);
        abs_f <= MAG_W'(num_f < 0 ? -num_f : num_f);
      end
      POST_LAUNCH: begin
        low_diff <= {1'b0, cell_sum[31:0]} - {1'b0, hood[31:0]};
      end
      POST_NOISE: begin
        residual[31:0] <= low_diff[31:0];
        residual[SUM_W-1:32] <= cell_sum[SUM_W-1:32] - (SUM_W - 32)'(hood[E_W-1:32]) -
            (SUM_W - 32)'(low_diff[32]);
      end
      default: ;
    endcase
  end

  // Units
  logic                     launch;
  logic                     div_t_done;
  logic                     div_f_done;
  logic [   FRAC_QUO_W-1:0] quo_t;
  logic [   FRAC_QUO_W-1:0] quo_f;
  logic                     root_done;
  logic [      MAG_W/2-1:0] root;
  logic                     angle_done;
  logic                     left_done;
  logic [CELLS_W+MAG_W-1:0] left_product;
  logic                     right_done;
  logic [      RIGHT_W-1:0] right_product;
  logic                     noise_done;
  logic [        SUM_W-1:0] noise_quotient;
  logic                     time_done;
  logic [     32+POS_W-1:0] time_product;
  logic                     freq_done;
  // Only bits 39 to 8 of the frequency product form the result
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    32+FBIN_W-1:0] freq_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        POS_W-1:0] pos;
  logic [       FBIN_W-1:0] fbin;
  logic                     time_started;

  assign launch = state == POST_LAUNCH;

  bdg_acq_frac_div #(
      .N_W(QUO_W),
      .D_W(DEN_W),
      .Q_W(FRAC_QUO_W)
  ) u_div_time (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (launch),
      .dividend({abs_t, 8'd0}),
      .divisor (den_t),
      .done    (div_t_done),
      .quotient(quo_t)
  );

  bdg_acq_frac_div #(
      .N_W(QUO_W),
      .D_W(DEN_W),
      .Q_W(FRAC_QUO_W)
  ) u_div_freq (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (launch),
      .dividend({abs_f, 8'd0}),
      .divisor (den_f),
      .done    (div_f_done),
      .quotient(quo_f)
  );

  bdg_acq_isqrt #(
      .IN_W(MAG_W)
  ) u_isqrt (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (launch),
      .radicand(peak_mag),
      .done    (root_done),
      .root    (root)
  );

  bdg_acq_cordic #(
      .IN_W(RAIL_W)
  ) u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(launch),
      .x_in (peak_re),
      .y_in (peak_im),
      .done (angle_done),
      .angle(phase)
  );

  bdg_acq_mul #(
      .A_W(CELLS_W),
      .B_W(MAG_W)
  ) u_mul_left (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (launch),
      .a      (cell_count),
      .b      (peak_mag),
      .done   (left_done),
      .product(left_product)
  );

  bdg_acq_mul #(
      .A_W(16),
      .B_W(SUM_W)
  ) u_mul_right (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (state == POST_FRACTION),
      .a      (cfar_alpha),
      .b      (residual),
      .done   (right_done),
      .product(right_product)
  );

  bdg_acq_div #(
      .N_W(SUM_W),
      .D_W(CELLS_W)
  ) u_div_noise (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (state == POST_FRACTION),
      .dividend(residual),
      .divisor (cell_count),
      .done    (noise_done),
      .quotient(noise_quotient)
  );

  // Fractions, 1/256 of a sample or a bin
  logic signed [8:0] frac_t;
  logic signed [8:0] frac_f;
  logic [MAX_LOG2:0] size;
  logic signed [MAX_LOG2+1:0] signed_bin;

  assign size = (MAX_LOG2 + 1)'(1) << fft_log2;
  assign signed_bin = ((MAX_LOG2 + 1)'(peak_bin) < (size >> 1)) ?
      (MAX_LOG2 + 2)'(peak_bin) : (MAX_LOG2 + 2)'(peak_bin) - (MAX_LOG2 + 2)'(size);

  always_ff @(posedge clk) begin
    if (state == POST_SCALE) begin
      frac_t <= (den_t == '0) ? '0 : (num_t < 0 ? -$signed(9'(quo_t)) : $signed(9'(quo_t)));
      frac_f <= (den_f == '0) ? '0 : (num_f < 0 ? -$signed(9'(quo_f)) : $signed(9'(quo_f)));
    end
  end

  // Chip timing
  logic             chip_done;
  logic [POS_W-1:0] chip_pos;

  bdg_acq_chip #(
      .RAIL_W(RAIL_W),
      .HYP_W (HYP_W)
  ) u_chip (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start && pm_mode),
      .hyp   (chip_hyp),
      .centre(chip_centre),
      .early (chip_early),
      .late  (chip_late),
      .done  (chip_done),
      .pos   (chip_pos)
  );

  assign pos  = pm_mode ? chip_pos : {peak_hyp, 8'd0} + POS_W'(frac_t);
  assign fbin = FBIN_W'($signed({signed_bin, 8'd0})) + FBIN_W'(frac_f);

  bdg_acq_mul #(
      .A_W(32),
      .B_W(POS_W)
  ) u_mul_time (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (state == POST_WAIT && !time_started),
      .a      (sample_period),
      .b      (pos),
      .done   (time_done),
      .product(time_product)
  );

  bdg_acq_mul #(
      .A_W(32),
      .B_W(FBIN_W)
  ) u_mul_freq (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (state == POST_WAIT && !time_started),
      .a      (freq_scale),
      .b      (fbin),
      .done   (freq_done),
      .product(freq_product)
  );

  // Control
  logic        all_done;
  logic [32:0] time_low;
  logic [63:0] time_shift;

  assign time_shift = 64'(time_product >> 24);

  assign all_done = time_started && time_done && freq_done && right_done && noise_done &&
      left_done && root_done && angle_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= POST_IDLE;
      time_started <= 1'b0;
    end else begin
      case (state)
        POST_IDLE: begin
          if (start) begin
            state <= POST_PREP1;
          end
        end
        POST_PREP1:    state <= POST_PREP2;
        POST_PREP2:    state <= POST_LAUNCH;
        POST_LAUNCH:   state <= POST_NOISE;
        POST_NOISE:    state <= POST_FRACTION;
        POST_FRACTION: state <= POST_SCALE;
        POST_SCALE: begin
          if (div_t_done && div_f_done && (chip_done || !pm_mode)) begin
            state        <= POST_WAIT;
            time_started <= 1'b0;
          end
        end
        POST_WAIT: begin
          time_started <= 1'b1;
          if (all_done) begin
            state <= POST_TIME_LO;
          end
        end
        POST_TIME_LO:  state <= POST_TIME_HI;
        POST_TIME_HI:  state <= POST_DONE;
        default: begin
          if (start) begin
            state <= POST_PREP1;
          end
        end
      endcase
    end
  end

  // Results
  logic [ LEFT_W-1:0] left;
  logic [RIGHT_W-1:0] right;
  logic               above_hi;
  logic               equal_hi;
  logic               above_lo;

  assign left  = {left_product, 8'd0};
  assign right = right_product;

  always_ff @(posedge clk) begin
    if (state == POST_TIME_LO) begin
      time_low <= {1'b0, win_time[31:0]} + {1'b0, time_shift[31:0]};
      above_hi <= RIGHT_W'(left) >> SPLIT > right >> SPLIT;
      equal_hi <= RIGHT_W'(left) >> SPLIT == right >> SPLIT;
      above_lo <= left[SPLIT-1:0] > right[SPLIT-1:0];
    end
    if (state == POST_TIME_HI) begin
      arrival_time <= {win_time[63:32] + time_shift[63:32] + 32'(time_low[32]), time_low[31:0]};
      detect <= above_hi || (equal_hi && above_lo);
      index <= 17'(pos >> 8);
      index_frac <= pos[7:0];
      freq <= freq_product[39:8];
      amplitude <= (root > (MAG_W / 2)'(16'hFFFF)) ? 16'hFFFF : 16'(root);
      peak <= (peak_mag > MAG_W'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF : 32'(peak_mag);
      noise <= (noise_quotient > SUM_W'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF : 32'(noise_quotient);
    end
  end

  assign done = state == POST_DONE;

endmodule
