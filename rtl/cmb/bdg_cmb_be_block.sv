// Block stage of the combiner's back end. From a block's sums it finds the
// coherent phase by CORDIC and the early-late ratio by a sequential divider,
// runs the lock test with a sequential multiplier, and turns the phase,
// trend and delay errors into loop steps on a second multiplier with one
// shared shifter. It then updates the loops when the block carries signal and
// the lock state in every case. A block that arrives while the previous one
// is still here is dropped.
module bdg_cmb_be_block
  import bdg_pkg::*;
  import bdg_cmb_be_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Only the block, loop and lock settings are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdg_cmb_cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               clear,
    input  logic                               block_valid,
    input  logic                               block_current,
    input  logic         [   CMB_NC_SUM_W-1:0] noncoherent,
    input  logic         [  CMB_MAG_SUM_W-1:0] late_sum,
    input  logic         [  CMB_MAG_SUM_W-1:0] early_sum,
    input  logic signed  [ CMB_COHERENT_W-1:0] coherent_i,
    input  logic signed  [ CMB_COHERENT_W-1:0] coherent_q,
    input  logic signed  [CMB_PHASE_SUM_W-1:0] phase_total,
    input  logic         [    CMB_ANGLE_W-1:0] trend,
    input  logic signed  [    CMB_PLAIN_W-1:0] plain_i,
    input  logic signed  [    CMB_PLAIN_W-1:0] plain_q,
    input  logic         [    CMB_POWER_W-1:0] power_a,
    input  logic         [    CMB_POWER_W-1:0] power_b,
    input  logic         [    CMB_DECIM_W-1:0] decim,
    input  logic         [     CMB_LOG2_W-1:0] block_ks,
    input  logic         [     CMB_LOG2_W-1:0] block_kb,
    input  logic         [    CMB_SCALE_W-1:0] freq_scale,
    output logic                               busy,
    output logic                               update,
    output logic signed  [      CMB_TAU_W-1:0] tau_step,
    output logic signed  [    CMB_THETA_W-1:0] theta_step,
    output logic signed  [     CMB_RATE_W-1:0] freq_step,
    input  logic signed  [     CMB_RATE_W-1:0] freq_corr,
    output logic                               locked,
    output logic                               lock_event,
    output logic                               unlock_event,
    output logic signed  [               31:0] r0_i,
    output logic signed  [               31:0] r0_q,
    output logic         [               31:0] status_power_a,
    output logic         [               31:0] status_power_b,
    output logic         [               31:0] blocks
);

  localparam int A1_W = 25;
  localparam int B1_W = 48;
  localparam int A2_W = 34;
  localparam int B2_W = 16;
  localparam int WIDE_W = 65;

  typedef enum logic [2:0] {
    L_IDLE,
    L_POWER,
    L_REFERENCE,
    L_THRESHOLD,
    L_COMPARE,
    L_DONE
  } lock_state_e;

  typedef enum logic [3:0] {
    M_IDLE,
    M_WAIT_INPUTS,
    M_START,
    M_MULTIPLY,
    M_SHIFT,
    M_SATURATE,
    M_NEXT,
    M_SUM,
    M_DONE
  } step_state_e;

  typedef enum logic [2:0] {
    OP_DELAY_DECIM,
    OP_DELAY_GAIN,
    OP_PHASE_KP,
    OP_PHASE_KI,
    OP_PHASE_SCALE,
    OP_TREND_GAIN,
    OP_TREND_SCALE
  } op_e;

  // Block inputs held for the whole computation
  logic                            running;
  logic                            current;
  logic         [CMB_NC_SUM_W-1:0] held_noncoherent;
  logic         [            34:0] late;
  logic         [            34:0] early;
  logic         [ CMB_ANGLE_W-1:0] held_phase;
  // Only the block, loop and lock settings are read from the copy
  /* verilator lint_off UNUSEDSIGNAL */
  bdg_cmb_cfg_t                    held_cfg;
  logic         [  CMB_LOG2_W-1:0] held_ks;
  logic         [  CMB_LOG2_W-1:0] held_kb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ CMB_ANGLE_W-1:0] held_trend;
  logic         [ CMB_POWER_W-1:0] held_power_a;
  logic         [ CMB_POWER_W-1:0] held_power_b;
  logic         [ CMB_DECIM_W-1:0] held_decim;
  logic         [            11:0] scale_mant;
  logic         [             3:0] scale_exp;
  logic signed  [ CMB_PLAIN_W-1:0] held_plain_i;
  logic signed  [ CMB_PLAIN_W-1:0] held_plain_q;

  // Phase
  logic signed  [            24:0] norm_i;
  logic signed  [            24:0] norm_q;
  logic         [             1:0] phase_wait;
  logic                            cordic_start;
  logic                            cordic_done;
  logic signed  [            26:0] cordic_unused_x;
  logic signed  [            26:0] cordic_unused_y;
  logic         [ CMB_ANGLE_W-1:0] coherent_angle;
  logic                            phase_ready;
  logic signed  [ CMB_ANGLE_W-1:0] phase_error;
  logic signed  [            16:0] phase_to_remove;
  logic signed  [            16:0] trend_to_remove;
  logic         [            16:0] phase_size;

  // Delay
  logic                            div_start;
  logic                            div_done;
  logic         [            14:0] ratio;
  logic                            delay_ready;
  logic signed  [            15:0] delay_error;

  // Lock test
  lock_state_e                     lock_state;
  logic                            mul1_start;
  logic signed  [        A1_W-1:0] mul1_a;
  logic         [        B1_W-1:0] mul1_b;
  logic                            mul1_done;
  logic signed  [   A1_W+B1_W-1:0] mul1_product;
  logic         [            47:0] reference;
  logic                            signal;
  logic                            good;

  // Steps
  step_state_e                     step_state;
  op_e                             op;
  logic                            mul2_start;
  logic signed  [        A2_W-1:0] mul2_a;
  logic         [        B2_W-1:0] mul2_b;
  logic                            mul2_done;
  logic signed  [   A2_W+B2_W-1:0] mul2_product;
  logic signed  [        A2_W-1:0] partial;
  logic signed  [      WIDE_W-1:0] shift_in;
  logic         [             6:0] shift_count;
  logic         [             6:0] shift_limited;
  logic signed  [      WIDE_W-1:0] shifted;
  logic signed  [            31:0] freq_sum;
  logic signed  [            32:0] freq_room_up;
  logic signed  [            32:0] freq_room_down;
  logic signed  [      WIDE_W-1:0] phase_term;
  logic signed  [      WIDE_W-1:0] trend_term;

  // Lock counts
  logic         [             7:0] good_run;
  logic         [             7:0] bad_run;
  logic                            finish;
  logic                            counts;

  function automatic logic signed [31:0] sat32(input logic signed [WIDE_W:0] value);
    if (value > (WIDE_W + 1)'(32'sh7fff_ffff)) begin
      return 32'sh7fff_ffff;
    end else if (value < -(WIDE_W + 1)'(33'sh0_8000_0000)) begin
      return 32'sh8000_0000;
    end
    return 32'(value);
  endfunction

  assign busy = running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (block_valid && !running) begin
      running <= 1'b1;
    end else if (finish) begin
      running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      current <= 1'b0;
    end else if (block_valid && !running) begin
      current <= block_current;
    end
    if (block_valid && !running) begin
      held_noncoherent <= noncoherent;
      late <= 35'(late_sum);
      early <= 35'(early_sum);
      held_phase <= 16'(phase_total >>> block_kb);
      held_ks <= block_ks;
      held_kb <= block_kb;
      held_cfg <= cfg;
      held_trend <= trend;
      held_power_a <= power_a;
      held_power_b <= power_b;
      held_decim <= decim;
      scale_mant <= freq_scale[11:0];
      scale_exp <= freq_scale[15:12];
      held_plain_i <= plain_i;
      held_plain_q <= plain_q;
    end
  end

  // Coherent phase at the block's last sub-block
  bdg_cmb_be_norm #(
      .IN_W (35),
      .OUT_W(25)
  ) u_norm (
      .clk  (clk),
      .x_in (coherent_i),
      .y_in (coherent_q),
      .x_out(norm_i),
      .y_out(norm_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_wait  <= '0;
      phase_ready <= 1'b0;
    end else begin
      phase_wait <= {phase_wait[0], block_valid && !running};
      if (block_valid && !running) begin
        phase_ready <= 1'b0;
      end else if (cordic_done && running) begin
        phase_ready <= 1'b1;
      end
    end
  end

  assign cordic_start = phase_wait[1];

  bdg_cmb_be_cordic #(
      .IN_W(25)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .rotate   (1'b0),
      .x_in     (norm_i),
      .y_in     (norm_q),
      .angle_in (16'd0),
      .done     (cordic_done),
      .x_out    (cordic_unused_x),
      .y_out    (cordic_unused_y),
      .angle_out(coherent_angle)
  );

  always_ff @(posedge clk) begin
    if (cordic_done) begin
      phase_error <= coherent_angle + held_phase;
    end
  end

  assign phase_to_remove = -17'(phase_error);
  assign trend_to_remove = -17'(signed'(held_trend));
  assign phase_size = phase_error < 0 ? 17'(-17'(phase_error)) : 17'(phase_error);

  // Early-late ratio
  assign div_start = phase_wait[0];

  bdg_cmb_be_div #(
      .D_W(35)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .num     (late >= early ? late - early : early - late),
      .den     (late + early),
      .done    (div_done),
      .quotient(ratio)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_ready <= 1'b0;
    end else if (block_valid && !running) begin
      delay_ready <= 1'b0;
    end else if (div_done && running) begin
      delay_ready <= 1'b1;
      delay_error <= late >= early ? 16'(ratio) : -16'(ratio);
    end
  end

  // Lock test: 256 nc >= lock_mag (power_a power_b >> ks)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_state <= L_IDLE;
    end else begin
      case (lock_state)
        L_IDLE: lock_state <= phase_wait[0] ? L_POWER : L_IDLE;
        L_POWER: lock_state <= mul1_done ? L_REFERENCE : L_POWER;
        L_REFERENCE: lock_state <= L_THRESHOLD;
        L_THRESHOLD: lock_state <= mul1_done ? L_COMPARE : L_THRESHOLD;
        L_COMPARE: lock_state <= L_DONE;
        default: lock_state <= finish ? L_IDLE : L_DONE;
      endcase
    end
  end

  assign mul1_start = phase_wait[0] || lock_state == L_REFERENCE;
  assign mul1_a = lock_state == L_REFERENCE ? A1_W'({1'b0, held_cfg.lock_mag}) : A1_W'({1'b0, held_power_a});
  assign mul1_b = lock_state == L_REFERENCE ? reference : B1_W'(held_power_b);

  bdg_cmb_be_mul #(
      .A_W(A1_W),
      .B_W(B1_W)
  ) u_mul1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul1_start),
      .a      (mul1_a),
      .b      (mul1_b),
      .done   (mul1_done),
      .product(mul1_product)
  );

  always_ff @(posedge clk) begin
    if (lock_state == L_POWER && mul1_done) begin
      reference <= 48'(mul1_product >> held_ks);
    end
    if (lock_state == L_COMPARE) begin
      signal <= (74'(held_noncoherent >> held_kb) << 8) >= 74'(unsigned'(mul1_product))
          && reference != '0;
    end
  end

  // Loop steps: products on the second multiplier, each scaled by 2^20 and
  // shifted right by its exponent, then saturated
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_state <= M_IDLE;
      op <= OP_DELAY_DECIM;
    end else begin
      case (step_state)
        M_IDLE: begin
          op <= OP_DELAY_DECIM;
          if (block_valid && !running) begin
            step_state <= M_WAIT_INPUTS;
          end
        end
        M_WAIT_INPUTS: step_state <= phase_ready && delay_ready ? M_START : M_WAIT_INPUTS;
        M_START: step_state <= M_MULTIPLY;
        M_MULTIPLY: begin
          if (mul2_done) begin
            step_state <= op == OP_DELAY_DECIM || op == OP_PHASE_KI || op == OP_TREND_GAIN
                ? M_NEXT : M_SHIFT;
          end
        end
        M_SHIFT: step_state <= M_SATURATE;
        M_SATURATE: step_state <= op == OP_TREND_SCALE ? M_SUM : M_NEXT;
        M_NEXT: begin
          op <= op_e'(op + 3'd1);
          step_state <= M_START;
        end
        M_SUM: step_state <= M_DONE;
        default: step_state <= finish ? M_IDLE : M_DONE;
      endcase
    end
  end

  always_comb begin
    mul2_a = A2_W'(delay_error);
    mul2_b = B2_W'(held_decim);
    case (op)
      OP_DELAY_DECIM: begin
        mul2_a = A2_W'(delay_error);
        mul2_b = B2_W'(held_decim);
      end
      OP_DELAY_GAIN: begin
        mul2_a = partial;
        mul2_b = held_cfg.delay_k.mant;
      end
      OP_PHASE_KP: begin
        mul2_a = A2_W'(phase_to_remove);
        mul2_b = held_cfg.phase_kp.mant;
      end
      OP_PHASE_KI: begin
        mul2_a = A2_W'(phase_to_remove);
        mul2_b = held_cfg.phase_ki.mant;
      end
      OP_PHASE_SCALE: begin
        mul2_a = partial;
        mul2_b = B2_W'(scale_mant);
      end
      OP_TREND_GAIN: begin
        mul2_a = A2_W'(trend_to_remove);
        mul2_b = held_cfg.freq_k.mant;
      end
      default: begin
        mul2_a = partial;
        mul2_b = B2_W'(scale_mant);
      end
    endcase
  end

  assign mul2_start = step_state == M_START;

  bdg_cmb_be_mul #(
      .A_W(A2_W),
      .B_W(B2_W)
  ) u_mul2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul2_start),
      .a      (mul2_a),
      .b      (mul2_b),
      .done   (mul2_done),
      .product(mul2_product)
  );

  // Right-shift counts: 20 minus each step's power of two
  always_comb begin
    case (op)
      OP_DELAY_GAIN: shift_count = 7'd19 + 7'(held_cfg.delay_k.shift);
      OP_PHASE_KP: shift_count = 7'd4 + 7'(held_cfg.phase_kp.shift);
      OP_PHASE_SCALE:
      shift_count = 7'(scale_exp) + 7'(held_ks) + 7'(held_kb) + 7'(held_cfg.phase_ki.shift);
      default: shift_count = 7'(scale_exp) + 7'(held_ks) + 7'(held_cfg.freq_k.shift);
    endcase
  end

  assign shift_limited = shift_count > 7'(WIDE_W - 1) ? 7'(WIDE_W - 1) : shift_count;

  always_ff @(posedge clk) begin
    if (step_state == M_MULTIPLY && mul2_done) begin
      partial  <= A2_W'(mul2_product);
      shift_in <= WIDE_W'(mul2_product) <<< 20;
    end
    if (step_state == M_SHIFT) begin
      shifted <= shift_in >>> shift_limited;
    end
    if (step_state == M_SATURATE) begin
      case (op)
        OP_DELAY_GAIN: tau_step <= sat32((WIDE_W + 1)'(shifted));
        OP_PHASE_KP: theta_step <= sat32((WIDE_W + 1)'(shifted));
        OP_PHASE_SCALE: phase_term <= shifted;
        default: trend_term <= shifted;
      endcase
    end
    if (step_state == M_SUM) begin
      freq_sum <= sat32((WIDE_W + 1)'(phase_term) + (WIDE_W + 1)'(trend_term));
    end
  end

  // The input side's freq_corr only changes at our own updates, so its room
  // is known ahead, and the step is cut so the sum there cannot wrap
  always_ff @(posedge clk) begin
    freq_room_up   <= 33'sh0_7fff_ffff - 33'(freq_corr);
    freq_room_down <= -33'sh0_8000_0000 - 33'(freq_corr);
    if (finish) begin
      if (33'(freq_sum) > freq_room_up) begin
        freq_step <= 32'(freq_room_up);
      end else if (33'(freq_sum) < freq_room_down) begin
        freq_step <= 32'(freq_room_down);
      end else begin
        freq_step <= freq_sum;
      end
    end
  end

  // Lock state and the block's end
  assign finish = running && lock_state == L_DONE && step_state == M_DONE;
  assign counts = finish && current && cfg.enable && !clear;
  assign good   = signal && phase_size <= 17'(held_cfg.lock_phase);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update <= 1'b0;
    end else begin
      update <= counts && signal;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
      good_run <= '0;
      bad_run <= '0;
      lock_event <= 1'b0;
      unlock_event <= 1'b0;
    end else begin
      lock_event   <= 1'b0;
      unlock_event <= 1'b0;
      if (clear || !cfg.enable) begin
        locked <= 1'b0;
        good_run <= '0;
        bad_run <= '0;
        unlock_event <= locked;
      end else if (counts) begin
        if (good) begin
          bad_run  <= '0;
          good_run <= good_run == 8'hff ? good_run : good_run + 1'b1;
          if (!locked && (good_run + 9'd1 >= {1'b0, cfg.lock_count} || cfg.lock_count == '0)) begin
            locked <= 1'b1;
            lock_event <= 1'b1;
          end
        end else begin
          good_run <= '0;
          bad_run  <= bad_run == 8'hff ? bad_run : bad_run + 1'b1;
          if (locked && (bad_run + 9'd1 >= {1'b0, cfg.unlock_count} || cfg.unlock_count == '0)) begin
            locked <= 1'b0;
            unlock_event <= 1'b1;
            bad_run <= '0;
          end
        end
      end
    end
  end

  // Status of the last finished block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks <= '0;
      r0_i <= '0;
      r0_q <= '0;
      status_power_a <= '0;
      status_power_b <= '0;
    end else if (finish) begin
      blocks <= blocks + 1'b1;
      r0_i <= 32'(held_plain_i >>> held_kb);
      r0_q <= 32'(held_plain_q >>> held_kb);
      status_power_a <= 32'(held_power_a);
      status_power_b <= 32'(held_power_b);
    end
  end

endmodule
