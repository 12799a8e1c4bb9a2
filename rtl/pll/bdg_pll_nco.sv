// Loop filter and NCO of the carrier loop. Gain products wait in a queue
// until the symbol eight places later is taken, and are then shifted into
// the terms of the phase, frequency and rate accumulators. The accumulators
// add their low halves in the clock after a symbol is taken and their high
// halves in the next, so the phase of a symbol is final one clock after it.
// In PM mode every chip steps the phase by the frequency, and only the first
// chip of a symbol takes the loop terms and updates frequency and rate.
module bdg_pll_nco
  import bdg_pkg::*;
  import bdg_pll_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Burst start with the acquisition phase and frequency
    input logic               idle,
    input logic               start,
    input logic        [15:0] start_phase,
    input logic signed [31:0] start_freq,

    // Symbols taken and detector outputs
    input logic      accept,
    input logic      accept_last,
    input logic      error_valid,
    input loop_err_t loop_error,

    output logic        [    ACC_W-1:0] theta,
    output logic signed [    ACC_W-1:0] freq,
    output logic signed [    ACC_W-1:0] rate,
    output logic        [QUARTER_W-1:0] nco_quarters,
    output logic                        update_open,
    output logic                        update_done,
    output logic        [QUEUE_PTR_W:0] queue_count
);

  // Queue pointers wrap on their own
  if (QUEUE_DEPTH != (1 << QUEUE_PTR_W)) begin : g_queue_depth_check
    $fatal(1, "bdg_pll_nco: error queue depth %0d is not 2**%0d", QUEUE_DEPTH, QUEUE_PTR_W);
  end

  typedef enum logic [1:0] {
    UPD_READY,
    UPD_LOW,
    UPD_HIGH
  } upd_state_e;

  upd_state_e upd_state;
  logic [DELAY_COUNT_W-1:0] accepted;
  logic step_symbol;

  // A symbol can be taken while the high halves are added
  assign update_open = (upd_state == UPD_READY || upd_state == UPD_HIGH);
  assign update_done = (upd_state == UPD_READY);

  // Carries and high term halves between the two NCO clocks
  logic [1:0] carry_theta;
  logic [1:0] carry_freq;
  logic carry_rate;
  logic [HALF_W-1:0] high_term1;
  logic [HALF_W-1:0] high_term2;
  logic [HALF_W-1:0] high_term3;

  // Loop error queue
  loop_err_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr;
  logic [QUEUE_PTR_W-1:0] queue_rd;
  logic queue_push;
  logic queue_pop;
  loop_err_t load_error;

  // Head of the queue as NCO terms, the unique-word rotation folded into term1
  logic head_valid;
  logic head_free;
  logic head_load;
  logic [ACC_W-1:0] head_term1;
  logic [ACC_W-1:0] head_term2;
  logic [ACC_W-1:0] head_term3;
  logic [QUARTER_W-1:0] head_rot;

  // The update of a symbol past the loop delay needs its error. The flag is
  // registered when the symbol is taken rather than decoded from the count,
  // because the decode sat ahead of the low-half adders on the worst path.
  logic need_error;
  logic low_step;
  assign low_step   = (upd_state == UPD_LOW) && (!need_error || head_valid);
  assign head_free  = !head_valid || (low_step && need_error);
  assign queue_pop  = head_free && (queue_count != '0);
  assign head_load  = head_free && ((queue_count != '0) || error_valid);
  assign load_error = (queue_count != '0) ? queue[queue_rd] : loop_error;
  assign queue_push = error_valid && !(head_free && queue_count == '0);

  function automatic logic [ACC_W-1:0] gain_term(logic signed [GAIN_PRODUCT_W-1:0] product,
                                                 logic [SHIFT_W-1:0] shift);
    /* verilator lint_off UNUSEDSIGNAL */
    // The accumulators wrap, so the bits above them are dropped
    logic signed [GAIN_PRODUCT_W+15:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    wide = ((GAIN_PRODUCT_W + 16)'(product) <<< 16) >>> shift;
    return ACC_W'(wide);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) queue[i] <= '0;
      head_valid <= 1'b0;
      head_term1 <= '0;
      head_term2 <= '0;
      head_term3 <= '0;
      head_rot   <= '0;
    end else if (idle) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      head_valid <= 1'b0;
    end else begin
      if (queue_push) begin
        queue[queue_wr] <= loop_error;
        queue_wr <= queue_wr + QUEUE_PTR_W'(1);
      end
      if (queue_pop) begin
        queue_rd <= queue_rd + QUEUE_PTR_W'(1);
      end
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(queue_push) - (QUEUE_PTR_W + 1)'(queue_pop);

      if (head_free) head_valid <= head_load;
      if (head_load) begin
        head_term1 <= gain_term(
            load_error.product1, load_error.shift1
        ) + (ACC_W'(load_error.rot) << (ACC_W - QUARTER_W));
        head_term2 <= gain_term(load_error.product2, load_error.shift2);
        head_term3 <= gain_term(load_error.product3, load_error.shift3);
        head_rot <= load_error.rot;
      end
    end
  end

  // Terms of this update, zero for the first symbols of a burst
  logic [ACC_W-1:0] term1;
  logic [ACC_W-1:0] term2;
  logic [ACC_W-1:0] term3;
  logic [QUARTER_W-1:0] term_rot;
  assign term1 = need_error ? head_term1 : '0;
  assign term2 = need_error ? head_term2 : '0;
  assign term3 = need_error ? head_term3 : '0;
  assign term_rot = need_error ? head_rot : QUARTER_W'(0);

  logic [HALF_W+1:0] low_theta;
  logic [HALF_W+1:0] low_freq;
  logic [  HALF_W:0] low_rate;
  assign low_theta = (HALF_W + 2)'(theta[HALF_W-1:0]) + (HALF_W + 2)'(freq[HALF_W-1:0])
      + (HALF_W + 2)'(term1[HALF_W-1:0]);
  assign low_freq = (HALF_W + 2)'(freq[HALF_W-1:0]) + (HALF_W + 2)'(rate[HALF_W-1:0])
      + (HALF_W + 2)'(term2[HALF_W-1:0]);
  assign low_rate = (HALF_W + 1)'(rate[HALF_W-1:0]) + (HALF_W + 1)'(term3[HALF_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_state <= UPD_READY;
      theta <= '0;
      freq <= '0;
      rate <= '0;
      carry_theta <= '0;
      carry_freq <= '0;
      carry_rate <= 1'b0;
      high_term1 <= '0;
      high_term2 <= '0;
      high_term3 <= '0;
      nco_quarters <= '0;
      accepted <= '0;
      step_symbol <= 1'b0;
      need_error <= 1'b0;
    end else begin
      // Update between symbols, low halves first
      case (upd_state)
        UPD_LOW: begin
          if (low_step) begin
            theta[HALF_W-1:0] <= low_theta[HALF_W-1:0];
            carry_theta <= low_theta[HALF_W+1:HALF_W];
            if (step_symbol) begin
              freq[HALF_W-1:0] <= low_freq[HALF_W-1:0];
              rate[HALF_W-1:0] <= low_rate[HALF_W-1:0];
              carry_freq <= low_freq[HALF_W+1:HALF_W];
              carry_rate <= low_rate[HALF_W];
            end
            high_term1 <= term1[ACC_W-1:HALF_W];
            high_term2 <= term2[ACC_W-1:HALF_W];
            high_term3 <= term3[ACC_W-1:HALF_W];
            nco_quarters <= nco_quarters + term_rot;
            upd_state <= UPD_HIGH;
          end
        end
        UPD_HIGH: begin
          theta[ACC_W-1:HALF_W] <= theta[ACC_W-1:HALF_W] + freq[ACC_W-1:HALF_W] + high_term1
              + HALF_W'(carry_theta);
          if (step_symbol) begin
            freq[ACC_W-1:HALF_W] <= freq[ACC_W-1:HALF_W] + rate[ACC_W-1:HALF_W] + high_term2
                + HALF_W'(carry_freq);
            rate[ACC_W-1:HALF_W] <= rate[ACC_W-1:HALF_W] + high_term3 + HALF_W'(carry_rate);
          end
          upd_state <= UPD_READY;
        end
        default: ;
      endcase

      // A new symbol restarts the update, a new burst loads the acquisition
      if (start) begin
        upd_state <= UPD_READY;
        theta <= {start_phase, 32'd0};
        freq <= ACC_W'(start_freq) <<< 16;
        rate <= '0;
        nco_quarters <= '0;
        accepted <= '0;
        step_symbol <= 1'b0;
        need_error <= 1'b0;
      end else if (accept) begin
        upd_state   <= UPD_LOW;
        step_symbol <= accept_last;
        need_error  <= accept_last && accepted >= DELAY_COUNT_W'(LOOP_DELAY - 1);
        if (accept_last && accepted != DELAY_COUNT_W'(LOOP_DELAY))
          accepted <= accepted + DELAY_COUNT_W'(1);
      end
    end
  end

endmodule
