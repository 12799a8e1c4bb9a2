// Sub-block stage of the combiner's back end. For each sub-block it adds the
// early and late magnitudes, |r0|^2 and the cross product with the previous
// sub-block into the block's sums, follows the phase trend from the angle of
// the cross-product sum and adds r0 turned back by that trend into the
// coherent sum. Two CORDICs work side by side, so a sub-block takes about 50
// clocks, less than the 64 that 16 pairs need in the correlators.
module bdg_cmb_be_sub
  import bdg_cmb_be_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              sub_valid,
    input  logic                              sub_first,
    input  logic                              sub_last,
    input  logic signed [        CMB_R_W-1:0] r0_i,
    input  logic signed [        CMB_R_W-1:0] r0_q,
    input  logic signed [        CMB_R_W-1:0] rp_i,
    input  logic signed [        CMB_R_W-1:0] rp_q,
    input  logic signed [        CMB_R_W-1:0] rm_i,
    input  logic signed [        CMB_R_W-1:0] rm_q,
    input  logic        [    CMB_POWER_W-1:0] sub_power_a,
    input  logic        [    CMB_POWER_W-1:0] sub_power_b,
    input  logic        [          TAG_W-1:0] sub_tag,
    input  logic        [     CMB_LOG2_W-1:0] sub_ks,
    input  logic        [     CMB_LOG2_W-1:0] sub_kb,
    output logic                              busy,
    output logic                              block_valid,
    output logic        [   CMB_NC_SUM_W-1:0] noncoherent,
    output logic        [  CMB_MAG_SUM_W-1:0] late_sum,
    output logic        [  CMB_MAG_SUM_W-1:0] early_sum,
    output logic signed [ CMB_COHERENT_W-1:0] coherent_i,
    output logic signed [ CMB_COHERENT_W-1:0] coherent_q,
    output logic signed [CMB_PHASE_SUM_W-1:0] phase_total,
    output logic        [    CMB_ANGLE_W-1:0] trend,
    output logic signed [    CMB_PLAIN_W-1:0] plain_i,
    output logic signed [    CMB_PLAIN_W-1:0] plain_q,
    output logic        [    CMB_POWER_W-1:0] power_a,
    output logic        [    CMB_POWER_W-1:0] power_b,
    output logic        [          TAG_W-1:0] tag,
    output logic        [     CMB_LOG2_W-1:0] block_ks,
    output logic        [     CMB_LOG2_W-1:0] block_kb
);

  localparam int R_W = 25;
  localparam int MAG_W = R_W + 2;
  localparam int PRODUCT_W = 2 * R_W;
  localparam int N_W = 58;
  localparam int X_W = 58;
  localparam int MAG_SUM_W = 34;
  localparam int C_W = 35;
  localparam int S_W = 33;
  localparam int PHASE_W = 25;
  localparam int PHASE_SUM_W = 34;

  typedef enum logic [3:0] {
    B_IDLE,
    B_MULTIPLY,
    B_SUM,
    B_ACCUMULATE,
    B_NORMALIZE,
    B_SCALE,
    B_VECTOR_START,
    B_VECTOR,
    B_ROTATE_START,
    B_ROTATE,
    B_DONE
  } chain_b_e;

  typedef enum logic [2:0] {
    A_IDLE,
    A_LATE,
    A_EARLY_START,
    A_EARLY,
    A_DONE
  } chain_a_e;

  chain_a_e                      state_a;
  chain_b_e                      state_b;
  logic                          first;
  logic                          first_mag;
  logic                          first_sum;
  logic                          first_coherent;
  logic                          last;
  logic signed [        R_W-1:0] cur_i;
  logic signed [        R_W-1:0] cur_q;
  logic signed [        R_W-1:0] prev_i;
  logic signed [        R_W-1:0] prev_q;

  // CORDIC A: early and late magnitudes
  logic                          cordic_a_start;
  logic signed [        R_W-1:0] cordic_a_x;
  logic signed [        R_W-1:0] cordic_a_y;
  logic                          cordic_a_done;
  logic signed [      MAG_W-1:0] cordic_a_mag;
  logic signed [      MAG_W-1:0] cordic_a_unused_y;
  logic        [CMB_ANGLE_W-1:0] cordic_a_unused_angle;

  // Products for |r0|^2 and the cross product
  logic        [            2:0] issue;
  logic        [            5:0] product_valid;
  logic        [            2:0] product_index         [4];
  logic signed [        R_W-1:0] mul_a;
  logic signed [        R_W-1:0] mul_b;
  logic signed [        R_W-1:0] mul_a_held;
  logic signed [        R_W-1:0] mul_b_held;
  logic signed [  PRODUCT_W-1:0] mul_product;
  logic signed [  PRODUCT_W-1:0] products              [6];
  logic        [        N_W-1:0] square;
  logic signed [        X_W-1:0] cross_i;
  logic signed [        X_W-1:0] cross_q;
  logic signed [        X_W-1:0] cross_sum_i;
  logic signed [        X_W-1:0] cross_sum_q;

  // CORDIC B: trend angle, then the turn of r0
  logic signed [        R_W-1:0] norm_i;
  logic signed [        R_W-1:0] norm_q;
  logic                          cordic_b_start;
  logic                          cordic_b_rotate;
  logic signed [        R_W-1:0] cordic_b_x;
  logic signed [        R_W-1:0] cordic_b_y;
  logic        [CMB_ANGLE_W-1:0] cordic_b_angle_in;
  logic                          cordic_b_done;
  logic signed [      MAG_W-1:0] cordic_b_x_out;
  logic signed [      MAG_W-1:0] cordic_b_y_out;
  logic        [CMB_ANGLE_W-1:0] cordic_b_angle;
  logic signed [    PHASE_W-1:0] phase;
  logic        [CMB_ANGLE_W-1:0] step;

  assign busy = state_a != A_IDLE || state_b != B_IDLE;

  always_ff @(posedge clk) begin
    // The sums each get a copy of the first flag, to keep its fan-out small
    if (sub_valid) begin
      first <= sub_first;
      first_mag <= sub_first;
      first_sum <= sub_first;
      first_coherent <= sub_first;
      last <= sub_last;
      cur_i <= r0_i;
      cur_q <= r0_q;
      if (!sub_first) begin
        prev_i <= cur_i;
        prev_q <= cur_q;
      end
    end
  end

  // Chain A
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_a <= A_IDLE;
    end else begin
      case (state_a)
        A_IDLE: state_a <= sub_valid ? A_LATE : A_IDLE;
        A_LATE: state_a <= cordic_a_done ? A_EARLY_START : A_LATE;
        A_EARLY_START: state_a <= A_EARLY;
        A_EARLY: state_a <= cordic_a_done ? A_DONE : A_EARLY;
        default: state_a <= state_b == B_DONE ? A_IDLE : A_DONE;
      endcase
    end
  end

  assign cordic_a_start = sub_valid || state_a == A_EARLY_START;
  assign cordic_a_x = sub_valid ? rp_i : rm_i;
  assign cordic_a_y = sub_valid ? rp_q : rm_q;

  always_ff @(posedge clk) begin
    if (cordic_a_done && state_a == A_LATE) begin
      late_sum <= (first_mag ? '0 : late_sum) + MAG_SUM_W'(unsigned'(cordic_a_mag));
    end
    if (cordic_a_done && state_a == A_EARLY) begin
      early_sum <= (first_mag ? '0 : early_sum) + MAG_SUM_W'(unsigned'(cordic_a_mag));
    end
  end

  bdg_cmb_be_cordic #(
      .IN_W(R_W)
  ) u_cordic_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_a_start),
      .rotate   (1'b0),
      .x_in     (cordic_a_x),
      .y_in     (cordic_a_y),
      .angle_in (16'd0),
      .done     (cordic_a_done),
      .x_out    (cordic_a_mag),
      .y_out    (cordic_a_unused_y),
      .angle_out(cordic_a_unused_angle)
  );

  // Chain B
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_b <= B_IDLE;
      issue   <= '0;
    end else begin
      case (state_b)
        B_IDLE: begin
          issue <= '0;
          if (sub_valid) begin
            state_b <= B_MULTIPLY;
          end
        end
        B_MULTIPLY: begin
          if (issue != 3'd6) begin
            issue <= issue + 1'b1;
          end
          if (product_valid == '1) begin
            state_b <= B_SUM;
          end
        end
        B_SUM: state_b <= B_ACCUMULATE;
        B_ACCUMULATE: state_b <= first ? B_ROTATE_START : B_NORMALIZE;
        B_NORMALIZE: state_b <= B_SCALE;
        B_SCALE: state_b <= B_VECTOR_START;
        B_VECTOR_START: state_b <= B_VECTOR;
        B_VECTOR: state_b <= cordic_b_done ? B_ROTATE_START : B_VECTOR;
        B_ROTATE_START: state_b <= B_ROTATE;
        B_ROTATE: state_b <= cordic_b_done ? B_DONE : B_ROTATE;
        default: state_b <= state_a == A_DONE ? B_IDLE : B_DONE;
      endcase
    end
  end

  // Six products, two clocks each through the multiplier
  always_comb begin
    case (issue)
      3'd0: begin
        mul_a = cur_i;
        mul_b = cur_i;
      end
      3'd1: begin
        mul_a = cur_q;
        mul_b = cur_q;
      end
      3'd2: begin
        mul_a = cur_i;
        mul_b = prev_i;
      end
      3'd3: begin
        mul_a = cur_q;
        mul_b = prev_q;
      end
      3'd4: begin
        mul_a = cur_q;
        mul_b = prev_i;
      end
      default: begin
        mul_a = cur_i;
        mul_b = prev_q;
      end
    endcase
  end

  // Operands through a register, so the select stays off the multiplier
  always_ff @(posedge clk) begin
    mul_a_held <= mul_a;
    mul_b_held <= mul_b;
  end

  bdg_cmb_be_wmul u_wmul (
      .clk    (clk),
      .a      (mul_a_held),
      .b      (mul_b_held),
      .product(mul_product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || state_b != B_MULTIPLY) begin
      product_valid <= '0;
      product_index <= '{3'd7, 3'd7, 3'd7, 3'd7};
    end else begin
      product_index[0] <= issue;
      product_index[1] <= product_index[0];
      product_index[2] <= product_index[1];
      product_index[3] <= product_index[2];
      if (product_index[2] < 3'd6) begin
        product_valid[product_index[2]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_b == B_MULTIPLY && product_index[2] < 3'd6) begin
      products[product_index[2]] <= mul_product;
    end
  end

  always_ff @(posedge clk) begin
    if (state_b == B_SUM) begin
      square  <= N_W'(unsigned'(products[0])) + N_W'(unsigned'(products[1]));
      cross_i <= X_W'(products[2]) + X_W'(products[3]);
      cross_q <= X_W'(products[4]) - X_W'(products[5]);
    end
  end

  always_ff @(posedge clk) begin
    if (state_b == B_ACCUMULATE) begin
      noncoherent <= (first_sum ? '0 : noncoherent) + square;
      plain_i <= (first_sum ? '0 : plain_i) + S_W'(cur_i);
      plain_q <= (first_sum ? '0 : plain_q) + S_W'(cur_q);
      if (first) begin
        cross_sum_i <= '0;
        cross_sum_q <= '0;
      end else begin
        cross_sum_i <= cross_sum_i + cross_i;
        cross_sum_q <= cross_sum_q + cross_q;
      end
    end
  end

  bdg_cmb_be_norm #(
      .IN_W (X_W),
      .OUT_W(R_W)
  ) u_norm (
      .clk  (clk),
      .x_in (cross_sum_i),
      .y_in (cross_sum_q),
      .x_out(norm_i),
      .y_out(norm_q)
  );

  // Trend and accumulated phase, unwrapped so that their sum gives the mean;
  // the first sub-block of a block sets both to 0
  always_ff @(posedge clk) begin
    if (state_b == B_ACCUMULATE && first) begin
      step  <= '0;
      phase <= '0;
    end
    if (state_b == B_VECTOR && cordic_b_done) begin
      step  <= cordic_b_angle;
      phase <= phase + PHASE_W'(signed'(cordic_b_angle));
    end
    if (state_b == B_ROTATE_START) begin
      phase_total <= (first ? '0 : phase_total) + PHASE_SUM_W'(phase);
    end
  end

  assign cordic_b_start = state_b == B_VECTOR_START || state_b == B_ROTATE_START;
  assign cordic_b_rotate = state_b == B_ROTATE_START;
  assign cordic_b_x = cordic_b_rotate ? cur_i : norm_i;
  assign cordic_b_y = cordic_b_rotate ? cur_q : norm_q;
  assign cordic_b_angle_in = -phase[CMB_ANGLE_W-1:0];

  bdg_cmb_be_cordic #(
      .IN_W(R_W)
  ) u_cordic_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_b_start),
      .rotate   (cordic_b_rotate),
      .x_in     (cordic_b_x),
      .y_in     (cordic_b_y),
      .angle_in (cordic_b_angle_in),
      .done     (cordic_b_done),
      .x_out    (cordic_b_x_out),
      .y_out    (cordic_b_y_out),
      .angle_out(cordic_b_angle)
  );

  always_ff @(posedge clk) begin
    if (state_b == B_ROTATE && cordic_b_done) begin
      coherent_i <= (first_coherent ? '0 : coherent_i) + C_W'(cordic_b_x_out);
      coherent_q <= (first_coherent ? '0 : coherent_q) + C_W'(cordic_b_y_out);
    end
  end

  // Block out when both chains are through the block's last sub-block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_valid <= 1'b0;
    end else begin
      block_valid <= state_a == A_DONE && state_b == B_DONE && last;
    end
  end

  always_ff @(posedge clk) begin
    if (sub_valid && sub_last) begin
      power_a <= sub_power_a;
      power_b <= sub_power_b;
      tag <= sub_tag;
      block_ks <= sub_ks;
      block_kb <= sub_kb;
    end
  end

  assign trend = step;

endmodule
