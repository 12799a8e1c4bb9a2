// Fine chip timing in PM mode. From the centre cell c0 and its neighbours
// half a chip early (cm) and late (cp) we form y = Re((cm - cp) c0*) and
// x = 2 |c0|^2, shift both right until they fit the CORDIC's 18-bit inputs,
// and take the angle. Its 1/64 is the timing error in 1/256 sample, which we
// subtract from the centre hypothesis. done rises 43 clocks after start,
// whatever the values, so it always ends before the post unit's divisions.
module bdg_acq_chip #(
    parameter int RAIL_W = 18,
    parameter int HYP_W  = 11
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic [   HYP_W-1:0] hyp,
    input  logic [2*RAIL_W-1:0] centre,
    input  logic [2*RAIL_W-1:0] early,
    input  logic [2*RAIL_W-1:0] late,
    output logic                done,
    output logic [ HYP_W+8-1:0] pos
);

  localparam int DIFF_W = RAIL_W + 1;
  localparam int PROD_W = DIFF_W + RAIL_W;
  localparam int Y_W = PROD_W + 1;
  localparam int X_W = 2 * RAIL_W + 1;
  localparam int ANGLE_IN_W = 18;
  // The last step's shift comes after the CORDIC has taken its inputs, so
  // 21 steps give the 20 shifts that a 38-bit y may need
  localparam int NORM_STEPS = 21;
  localparam int POS_W = HYP_W + 8;
  localparam int WIDE_W = POS_W + 2;

  typedef enum logic [2:0] {
    CHIP_IDLE,
    CHIP_DIFF,
    CHIP_PRODUCT,
    CHIP_SUM,
    CHIP_NORMALIZE,
    CHIP_ANGLE,
    CHIP_POSITION,
    CHIP_DONE
  } chip_state_e;

  chip_state_e                state;

  // Differences and products
  logic signed [  RAIL_W-1:0] centre_re;
  logic signed [  RAIL_W-1:0] centre_im;
  logic signed [  RAIL_W-1:0] early_re;
  logic signed [  RAIL_W-1:0] early_im;
  logic signed [  RAIL_W-1:0] late_re;
  logic signed [  RAIL_W-1:0] late_im;
  logic        [   HYP_W-1:0] centre_hyp;
  logic signed [  DIFF_W-1:0] diff_re;
  logic signed [  DIFF_W-1:0] diff_im;
  logic signed [  PROD_W-1:0] cross_re;
  logic signed [  PROD_W-1:0] cross_im;
  logic        [2*RAIL_W-1:0] square_re;
  logic        [2*RAIL_W-1:0] square_im;
  logic signed [     Y_W-1:0] y;
  logic        [     X_W-1:0] x;
  logic                       x_zero;

  assign centre_re = $signed(centre[RAIL_W-1:0]);
  assign centre_im = $signed(centre[2*RAIL_W-1:RAIL_W]);
  assign early_re  = $signed(early[RAIL_W-1:0]);
  assign early_im  = $signed(early[2*RAIL_W-1:RAIL_W]);
  assign late_re   = $signed(late[RAIL_W-1:0]);
  assign late_im   = $signed(late[2*RAIL_W-1:RAIL_W]);

  always_ff @(posedge clk) begin
    if (state == CHIP_DIFF) begin
      centre_hyp <= hyp;
      diff_re    <= DIFF_W'(early_re) - DIFF_W'(late_re);
      diff_im    <= DIFF_W'(early_im) - DIFF_W'(late_im);
    end
    if (state == CHIP_PRODUCT) begin
      cross_re  <= PROD_W'(diff_re) * PROD_W'(centre_re);
      cross_im  <= PROD_W'(diff_im) * PROD_W'(centre_im);
      square_re <= (2 * RAIL_W)'(centre_re) * (2 * RAIL_W)'(centre_re);
      square_im <= (2 * RAIL_W)'(centre_im) * (2 * RAIL_W)'(centre_im);
    end
  end

  // Normalization: one shift per clock while either value is too wide
  logic [4:0] step;
  logic       fits;

  assign fits = !(|x[X_W-1:ANGLE_IN_W-1]) &&
      ((&y[Y_W-1:ANGLE_IN_W-1]) || !(|y[Y_W-1:ANGLE_IN_W-1]));

  always_ff @(posedge clk) begin
    if (state == CHIP_SUM) begin
      y      <= Y_W'(cross_re) + Y_W'(cross_im);
      x      <= {square_re + square_im, 1'b0};
      x_zero <= (square_re == '0) && (square_im == '0);
    end else if (state == CHIP_NORMALIZE && !fits) begin
      x <= x >> 1;
      y <= y >>> 1;
    end
  end

  // Angle
  logic        angle_start;
  logic        angle_done;
  logic [15:0] angle;

  assign angle_start = state == CHIP_NORMALIZE && step == 5'(NORM_STEPS - 1);

  bdg_acq_cordic #(
      .IN_W(ANGLE_IN_W)
  ) u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(angle_start),
      .x_in (ANGLE_IN_W'(x)),
      .y_in (ANGLE_IN_W'(y)),
      .done (angle_done),
      .angle(angle)
  );

  // Position: 256 hc - (z + 32) >> 6, clamped to the field
  logic signed [      10:0] shift;
  logic signed [WIDE_W-1:0] wide;

  assign shift = x_zero ? '0 : 11'(($signed(angle) + 17'sd32) >>> 6);
  assign wide  = $signed({2'b00, centre_hyp, 8'd0}) - WIDE_W'(shift);

  always_ff @(posedge clk) begin
    if (state == CHIP_POSITION) begin
      if (wide < 0) begin
        pos <= '0;
      end else if (wide[WIDE_W-1:POS_W] != '0) begin
        pos <= '1;
      end else begin
        pos <= wide[POS_W-1:0];
      end
    end
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHIP_IDLE;
      step  <= '0;
    end else begin
      case (state)
        CHIP_DIFF:    state <= CHIP_PRODUCT;
        CHIP_PRODUCT: state <= CHIP_SUM;
        CHIP_SUM: begin
          state <= CHIP_NORMALIZE;
          step  <= '0;
        end
        CHIP_NORMALIZE: begin
          step <= step + 1'b1;
          if (angle_start) begin
            state <= CHIP_ANGLE;
          end
        end
        CHIP_ANGLE: begin
          if (angle_done) begin
            state <= CHIP_POSITION;
          end
        end
        CHIP_POSITION: state <= CHIP_DONE;
        default: ;
      endcase
      if (start) begin
        state <= CHIP_DIFF;
      end
    end
  end

  assign done = state == CHIP_DONE;

endmodule
