// Es/N0 estimators and LLR gain. The preamble sums feed a data-aided
// estimate (in-phase for PSK, complex amplitude for PM), and payload blocks
// feed M2M4 estimates, each run as a short program on the sequential float
// unit. Payload block n uses the gain from
// block n-2 (the preamble's for blocks 0 and 1), and its first symbol waits
// until that estimate is finished, so the gains never depend on the replay
// rate.
module bdg_dmp_snr
  import bdg_pkg::*;
  import bdg_dmp_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic        [         7:0] llr_scale,
    input  logic        [         3:0] m2m4_log2,
    input  logic                       pm,
    input  logic signed [SYMBOL_W-1:0] z_i,
    input  logic signed [SYMBOL_W-1:0] z_q,
    input  logic                       da_acc,
    input  logic                       da_neg,
    input  logic                       da_go,
    input  logic        [        12:0] da_count,
    input  logic                       pay_acc,
    output logic                       pay_ready,
    output logic                       gain_valid,
    output bdg_float_t                 gain_bpsk,
    output bdg_float_t                 gain_qpsk,
    output logic        [        15:0] snr_pre,
    output logic        [        15:0] snr_pay,
    output logic                       idle
);

  localparam int SQ_W = 2 * SYMBOL_W;
  localparam int Q_SHIFT = 12;
  localparam int Q_W = SQ_W + 1 - Q_SHIFT;
  localparam int Q_LOW_W = (Q_W + 1) / 2;
  localparam int BLK_W = 16;
  localparam int MIN_BLOCK_LOG2 = 7;
  localparam int STEP_W = 5;
  localparam int LAST_STEP = 13;
  localparam int PM_LAST_STEP = 20;

  // ---------------------------------------------------------------------------
  // Accumulation pipeline
  // ---------------------------------------------------------------------------

  logic s1_da;
  logic s1_pay;
  logic s1_neg;
  logic s1_last;
  logic signed [SYMBOL_W-1:0] s1_i;
  logic signed [SYMBOL_W-1:0] s1_q;

  logic s2_da;
  logic s2_pay;
  logic s2_last;
  logic signed [SYMBOL_W:0] s2_signed;
  logic signed [SYMBOL_W:0] s2_signed_q;
  logic [SQ_W:0] s2_power;

  logic s3_pay;
  logic s3_last;
  logic [SQ_W:0] s3_power;
  logic [2*Q_W-Q_LOW_W-1:0] s3_square_high;
  logic [Q_W+Q_LOW_W-1:0] s3_square_low;

  logic s4_pay;
  logic s4_last;
  logic [SQ_W:0] s4_power;
  logic [2*Q_W-1:0] s4_power_sq;

  logic [3:0] block_log2;
  assign block_log2 = (m2m4_log2 < 4'(MIN_BLOCK_LOG2)) ? 4'(MIN_BLOCK_LOG2) : m2m4_log2;

  logic [BLK_W-1:0] blk_pos;
  logic [BLK_W-1:0] blk_index;
  logic [BLK_W-1:0] jobs_done;
  logic blk_last;
  assign blk_last = (blk_pos == ((BLK_W'(1) << block_log2) - BLK_W'(1)));

  logic signed [SQ_W-1:0] square_i;
  logic signed [SQ_W-1:0] square_q;
  assign square_i = SQ_W'(s1_i) * SQ_W'(s1_i);
  assign square_q = SQ_W'(s1_q) * SQ_W'(s1_q);

  logic [Q_W-1:0] s2_q_value;
  assign s2_q_value = Q_W'(s2_power >> Q_SHIFT);

  // Data-aided sums
  logic signed [28:0] da_s1;
  logic signed [28:0] da_s1_q;
  logic [44:0] da_s2;

  // Block sums and the snapshot waiting for the float unit
  logic [47:0] blk_s2;
  logic [63:0] blk_s4;
  logic snap_pending;
  logic [47:0] snap_s2;
  logic [63:0] snap_s4;
  logic snap_parity;
  logic [47:0] job_s2;
  logic [63:0] job_s4;

  // Gain switch at the first symbol of block n >= 2
  logic switch_due;
  logic switch_wait;
  assign switch_due  = (blk_pos == '0) && (blk_index >= BLK_W'(2));
  assign switch_wait = switch_due && (jobs_done < blk_index - BLK_W'(1));
  assign pay_ready   = !switch_wait;

  // Estimates per block parity
  bdg_float_t est_bpsk[2];
  bdg_float_t est_qpsk[2];
  logic est_ok[2];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_da <= 1'b0;
      s1_pay <= 1'b0;
      s1_neg <= 1'b0;
      s1_last <= 1'b0;
      s1_i <= '0;
      s1_q <= '0;
      s2_da <= 1'b0;
      s2_pay <= 1'b0;
      s2_last <= 1'b0;
      s2_signed <= '0;
      s2_signed_q <= '0;
      s2_power <= '0;
      s3_pay <= 1'b0;
      s3_last <= 1'b0;
      s3_power <= '0;
      s3_square_high <= '0;
      s3_square_low <= '0;
      s4_pay <= 1'b0;
      s4_last <= 1'b0;
      s4_power <= '0;
      s4_power_sq <= '0;
      blk_pos <= '0;
      blk_index <= '0;
      da_s1 <= '0;
      da_s1_q <= '0;
      da_s2 <= '0;
      blk_s2 <= '0;
      blk_s4 <= '0;
    end else begin
      s1_da <= da_acc;
      s1_pay <= pay_acc;
      s1_neg <= da_neg;
      s1_last <= pay_acc && blk_last;
      s1_i <= z_i;
      s1_q <= z_q;

      if (pay_acc) begin
        if (blk_last) begin
          blk_pos   <= '0;
          blk_index <= blk_index + BLK_W'(1);
        end else begin
          blk_pos <= blk_pos + BLK_W'(1);
        end
      end

      s2_da <= s1_da;
      s2_pay <= s1_pay;
      s2_last <= s1_last;
      s2_signed <= s1_neg ? -(SYMBOL_W + 1)'(s1_i) : (SYMBOL_W + 1)'(s1_i);
      s2_signed_q <= s1_neg ? -(SYMBOL_W + 1)'(s1_q) : (SYMBOL_W + 1)'(s1_q);
      s2_power <= (SQ_W + 1)'(square_i) + (SQ_W + 1)'(square_q);

      if (s2_da) begin
        da_s1   <= da_s1 + 29'(s2_signed);
        da_s1_q <= da_s1_q + 29'(s2_signed_q);
        da_s2   <= da_s2 + 45'(s2_power);
      end

      s3_pay <= s2_pay;
      s3_last <= s2_last;
      s3_power <= s2_power;

      // The square is split in two partial products to meet the clock
      s3_square_high <= s2_q_value * s2_q_value[Q_W-1:Q_LOW_W];
      s3_square_low <= s2_q_value * s2_q_value[Q_LOW_W-1:0];

      s4_pay <= s3_pay;
      s4_last <= s3_last;
      s4_power <= s3_power;
      s4_power_sq <= ((2 * Q_W)'(s3_square_high) << Q_LOW_W) + (2 * Q_W)'(s3_square_low);

      if (s4_pay) begin
        if (s4_last) begin
          blk_s2 <= '0;
          blk_s4 <= '0;
        end else begin
          blk_s2 <= blk_s2 + 48'(s4_power);
          blk_s4 <= blk_s4 + 64'(s4_power_sq);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Programs on the float unit
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_ISSUE,
    SEQ_WAIT
  } seq_state_e;

  typedef enum logic [2:0] {
    INT_S1,
    INT_S2,
    INT_COUNT,
    INT_SCALE,
    INT_BLK_S2,
    INT_BLK_S4,
    INT_S1_Q,
    INT_COUNT_LESS1
  } int_sel_e;

  seq_state_e seq_state;
  // The last preamble sums land three clocks after the symbol
  logic [2:0] da_go_delay;
  logic prog_m2m4;
  logic [STEP_W-1:0] prog_step;
  logic last_step;
  logic da_pending;
  logic degenerate;
  logic job_parity;
  bdg_float_t regs[8];

  bdg_fop_e step_op;
  logic [2:0] step_a;
  logic [2:0] step_b;
  logic [2:0] step_dst;
  int_sel_e step_int;
  logic signed [7:0] step_xoff;

  always_comb begin
    step_op = FOP_FLT;
    step_a = 3'd0;
    step_b = 3'd0;
    step_dst = 3'd0;
    step_int = INT_S1;
    step_xoff = '0;
    if (!prog_m2m4 && !pm) begin
      case (prog_step)
        5'd0: begin
          step_int = INT_S1;
          step_dst = 3'd0;
        end
        5'd1: begin
          step_int = INT_S2;
          step_dst = 3'd1;
        end
        5'd2: begin
          step_int = INT_COUNT;
          step_dst = 3'd2;
        end
        5'd3: begin
          step_op  = FOP_MUL;
          step_a   = 3'd2;
          step_b   = 3'd1;
          step_dst = 3'd3;
        end
        5'd4: begin
          step_op  = FOP_MUL;
          step_a   = 3'd0;
          step_b   = 3'd0;
          step_dst = 3'd4;
        end
        5'd5: begin
          step_op  = FOP_SUB;
          step_a   = 3'd3;
          step_b   = 3'd4;
          step_dst = 3'd3;
        end
        5'd6: begin
          step_op  = FOP_RECIP;
          step_a   = 3'd3;
          step_dst = 3'd3;
        end
        5'd7: begin
          step_op  = FOP_MUL;
          step_a   = 3'd4;
          step_b   = 3'd3;
          step_dst = 3'd4;
        end
        5'd8: begin
          step_op = FOP_FIX;
          step_a = 3'd4;
          step_xoff = 8'sd8;
        end
        5'd9: begin
          step_op  = FOP_MUL;
          step_a   = 3'd2;
          step_b   = 3'd0;
          step_dst = 3'd5;
        end
        5'd10: begin
          step_op = FOP_MUL;
          step_a = 3'd5;
          step_b = 3'd3;
          step_dst = 3'd5;
          step_xoff = 8'sd2;
        end
        5'd11: begin
          step_int = INT_SCALE;
          step_dst = 3'd6;
        end
        5'd12: begin
          step_op = FOP_MUL;
          step_a = 3'd5;
          step_b = 3'd6;
          step_dst = 3'd5;
          step_xoff = -8'sd4;
        end
        default: begin
          step_op  = FOP_MUL;
          step_a   = 3'd5;
          step_b   = 3'd7;
          step_dst = 3'd6;
        end
      endcase
    end else if (!prog_m2m4) begin
      // M = S1i^2 + S1q^2, snr = (M - S2) / (N S2 - M), A / N0 from the same terms
      case (prog_step)
        5'd0: begin
          step_int = INT_S1;
          step_dst = 3'd0;
        end
        5'd1: begin
          step_int = INT_S1_Q;
          step_dst = 3'd1;
        end
        5'd2: begin
          step_op  = FOP_MUL;
          step_a   = 3'd0;
          step_b   = 3'd0;
          step_dst = 3'd0;
        end
        5'd3: begin
          step_op  = FOP_MUL;
          step_a   = 3'd1;
          step_b   = 3'd1;
          step_dst = 3'd1;
        end
        5'd4: begin
          step_op  = FOP_ADD;
          step_a   = 3'd0;
          step_b   = 3'd1;
          step_dst = 3'd0;
        end
        5'd5: begin
          step_int = INT_S2;
          step_dst = 3'd1;
        end
        5'd6: begin
          step_int = INT_COUNT;
          step_dst = 3'd2;
        end
        5'd7: begin
          step_op  = FOP_MUL;
          step_a   = 3'd2;
          step_b   = 3'd1;
          step_dst = 3'd3;
        end
        5'd8: begin
          step_op  = FOP_SUB;
          step_a   = 3'd3;
          step_b   = 3'd0;
          step_dst = 3'd3;
        end
        5'd9: begin
          step_op  = FOP_SUB;
          step_a   = 3'd0;
          step_b   = 3'd1;
          step_dst = 3'd4;
        end
        5'd10: begin
          step_op  = FOP_RECIP;
          step_a   = 3'd3;
          step_dst = 3'd3;
        end
        5'd11: begin
          step_op  = FOP_MUL;
          step_a   = 3'd4;
          step_b   = 3'd3;
          step_dst = 3'd5;
        end
        5'd12: begin
          step_op = FOP_FIX;
          step_a = 3'd5;
          step_xoff = 8'sd8;
        end
        5'd13: begin
          step_int = INT_COUNT_LESS1;
          step_dst = 3'd6;
        end
        5'd14: begin
          step_op  = FOP_MUL;
          step_a   = 3'd6;
          step_b   = 3'd2;
          step_dst = 3'd6;
        end
        5'd15: begin
          step_op  = FOP_MUL;
          step_a   = 3'd4;
          step_b   = 3'd6;
          step_dst = 3'd4;
        end
        5'd16: begin
          step_op  = FOP_SQRT;
          step_a   = 3'd4;
          step_dst = 3'd4;
        end
        5'd17: begin
          step_op = FOP_MUL;
          step_a = 3'd4;
          step_b = 3'd3;
          step_dst = 3'd5;
          step_xoff = 8'sd2;
        end
        5'd18: begin
          step_int = INT_SCALE;
          step_dst = 3'd6;
        end
        5'd19: begin
          step_op = FOP_MUL;
          step_a = 3'd5;
          step_b = 3'd6;
          step_dst = 3'd5;
          step_xoff = -8'sd4;
        end
        default: begin
          step_op  = FOP_MUL;
          step_a   = 3'd5;
          step_b   = 3'd7;
          step_dst = 3'd6;
        end
      endcase
    end else begin
      case (prog_step)
        5'd0: begin
          step_int  = INT_BLK_S2;
          step_dst  = 3'd0;
          step_xoff = -8'(block_log2);
        end
        5'd1: begin
          step_int  = INT_BLK_S4;
          step_dst  = 3'd1;
          step_xoff = 8'(Q_SHIFT * 2) - 8'(block_log2);
        end
        5'd2: begin
          step_op = FOP_MUL;
          step_a = 3'd0;
          step_b = 3'd0;
          step_dst = 3'd2;
          step_xoff = 8'sd1;
        end
        5'd3: begin
          step_op  = FOP_SUB;
          step_a   = 3'd2;
          step_b   = 3'd1;
          step_dst = 3'd2;
        end
        5'd4: begin
          step_op  = FOP_SQRT;
          step_a   = 3'd2;
          step_dst = 3'd3;
        end
        5'd5: begin
          step_op  = FOP_SUB;
          step_a   = 3'd0;
          step_b   = 3'd3;
          step_dst = 3'd4;
        end
        5'd6: begin
          step_op  = FOP_RECIP;
          step_a   = 3'd4;
          step_dst = 3'd5;
        end
        5'd7: begin
          step_op  = FOP_MUL;
          step_a   = 3'd3;
          step_b   = 3'd5;
          step_dst = 3'd6;
        end
        5'd8: begin
          step_op = FOP_FIX;
          step_a = 3'd6;
          step_xoff = 8'sd8;
        end
        5'd9: begin
          step_op  = FOP_SQRT;
          step_a   = 3'd3;
          step_dst = 3'd3;
        end
        5'd10: begin
          step_op = FOP_MUL;
          step_a = 3'd3;
          step_b = 3'd5;
          step_dst = 3'd3;
          step_xoff = 8'sd2;
        end
        5'd11: begin
          step_int = INT_SCALE;
          step_dst = 3'd6;
        end
        5'd12: begin
          step_op = FOP_MUL;
          step_a = 3'd3;
          step_b = 3'd6;
          step_dst = 3'd3;
          step_xoff = -8'sd4;
        end
        default: begin
          step_op  = FOP_MUL;
          step_a   = 3'd3;
          step_b   = 3'd7;
          step_dst = 3'd6;
        end
      endcase
    end
  end

  assign last_step = (prog_step == STEP_W'((pm && !prog_m2m4) ? PM_LAST_STEP : LAST_STEP));

  logic [63:0] int_value;
  always_comb begin
    case (step_int)
      INT_S1: int_value = 64'(da_s1[28] ? 29'(-da_s1) : 29'(da_s1));
      INT_S2: int_value = 64'(da_s2);
      INT_COUNT: int_value = 64'(da_count);
      INT_SCALE: int_value = 64'(llr_scale);
      INT_BLK_S2: int_value = 64'(job_s2);
      INT_S1_Q: int_value = 64'(da_s1_q[28] ? 29'(-da_s1_q) : 29'(da_s1_q));
      INT_COUNT_LESS1: int_value = 64'(da_count - 13'd1);
      default: int_value = job_s4;
    endcase
  end

  logic fpu_start;
  logic fpu_busy;
  logic fpu_done;
  bdg_float_t fpu_result;
  logic [15:0] fpu_fix;

  assign fpu_start = (seq_state == SEQ_ISSUE);

  bdg_dmp_fpu u_fpu (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (fpu_start),
      .op     (step_op),
      .a      (regs[step_a]),
      .b      (regs[step_b]),
      .int_in (int_value),
      .xoff   (step_xoff),
      .busy   (fpu_busy),
      .done   (fpu_done),
      .result (fpu_result),
      .fix_out(fpu_fix)
  );

  logic snap_take;
  assign snap_take = (seq_state == SEQ_IDLE) && !da_pending && (da_go_delay == '0) && snap_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      seq_state <= SEQ_IDLE;
      prog_m2m4 <= 1'b0;
      prog_step <= '0;
      da_pending <= 1'b0;
      da_go_delay <= '0;
      degenerate <= 1'b0;
      job_parity <= 1'b0;
      jobs_done <= '0;
      snap_pending <= 1'b0;
      snap_s2 <= '0;
      snap_s4 <= '0;
      snap_parity <= 1'b0;
      job_s2 <= '0;
      job_s4 <= '0;
      gain_valid <= 1'b0;
      gain_bpsk <= '0;
      gain_qpsk <= '0;
      snr_pre <= '0;
      snr_pay <= '0;
      for (int i = 0; i < 7; i++) regs[i] <= '0;
      regs[7] <= INV_SQRT2;
      for (int p = 0; p < 2; p++) begin
        est_bpsk[p] <= '0;
        est_qpsk[p] <= '0;
        est_ok[p]   <= 1'b0;
      end
    end else begin
      da_go_delay <= {da_go_delay[1:0], da_go};
      if (da_go_delay[2]) da_pending <= 1'b1;

      // Block snapshot
      if (s4_pay && s4_last) begin
        snap_pending <= 1'b1;
        snap_s2 <= blk_s2 + 48'(s4_power);
        snap_s4 <= blk_s4 + 64'(s4_power_sq);
        snap_parity <= blk_index[0] ^ 1'b1;
      end

      // Gain switch
      if (pay_acc && switch_due && est_ok[blk_index[0]]) begin
        gain_bpsk <= est_bpsk[blk_index[0]];
        gain_qpsk <= est_qpsk[blk_index[0]];
      end

      case (seq_state)
        SEQ_IDLE: begin
          if (da_pending) begin
            da_pending <= 1'b0;
            prog_m2m4  <= 1'b0;
            prog_step  <= '0;
            seq_state  <= SEQ_ISSUE;
          end else if (snap_take) begin
            if (!(s4_pay && s4_last)) snap_pending <= 1'b0;
            job_parity <= snap_parity;
            job_s2 <= snap_s2;
            job_s4 <= snap_s4;
            degenerate <= 1'b0;
            prog_m2m4 <= 1'b1;
            prog_step <= '0;
            seq_state <= SEQ_ISSUE;
          end
        end

        SEQ_ISSUE: seq_state <= SEQ_WAIT;

        SEQ_WAIT: begin
          if (fpu_done) begin
            if (step_op != FOP_FIX) regs[step_dst] <= fpu_result;
            if (step_op == FOP_FIX) begin
              if (prog_m2m4) snr_pay <= fpu_fix;
              else snr_pre <= fpu_fix;
            end
            if (prog_m2m4 && (prog_step == 5'd4 || prog_step == 5'd5)
                && fpu_result.mant == '0) begin
              degenerate <= 1'b1;
            end
            if (last_step) begin
              seq_state <= SEQ_IDLE;
              if (prog_m2m4) begin
                est_bpsk[job_parity] <= regs[3];
                est_qpsk[job_parity] <= fpu_result;
                est_ok[job_parity] <= !degenerate;
                jobs_done <= jobs_done + BLK_W'(1);
              end else begin
                gain_bpsk  <= regs[5];
                gain_qpsk  <= fpu_result;
                gain_valid <= 1'b1;
              end
            end else begin
              prog_step <= prog_step + 5'd1;
              seq_state <= SEQ_ISSUE;
            end
          end
        end

        default: seq_state <= SEQ_IDLE;
      endcase
    end
  end

  assign idle = (seq_state == SEQ_IDLE) && !da_pending && (da_go_delay == '0) && !snap_pending && !s1_pay && !s2_pay
      && !s3_pay && !s4_pay && !s1_da && !s2_da;

  /* verilator lint_off UNUSEDSIGNAL */
  // Busy is implied by the sequencer state
  logic unused_busy;
  assign unused_busy = fpu_busy;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
