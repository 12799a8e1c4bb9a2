// Correlators of the combiner's back end. Counted pairs are numbered into
// sub-blocks and blocks as they arrive and wait in a short queue. One pipeline
// of four multipliers then spends four clocks on each pair: A conj(B), the
// late and early products against the previous pair, and the two powers. The
// sums of each sub-block leave scaled to means per pair, with the block's
// powers on its last sub-block.
module bdg_cmb_be_corr
  import bdg_pkg::*;
  import bdg_cmb_be_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [ CMB_LOG2_W-1:0] ks_log2,
    input  logic        [ CMB_LOG2_W-1:0] kb_log2,
    input  logic                          push,
    input  logic                          push_restart,
    input  bdg_sample_t                   push_a,
    input  bdg_sample_t                   push_b,
    input  logic        [      TAG_W-1:0] push_tag,
    output logic                          lost,
    output logic                          sub_valid,
    output logic                          sub_first,
    output logic                          sub_last,
    output logic signed [    CMB_R_W-1:0] r0_i,
    output logic signed [    CMB_R_W-1:0] r0_q,
    output logic signed [    CMB_R_W-1:0] rp_i,
    output logic signed [    CMB_R_W-1:0] rp_q,
    output logic signed [    CMB_R_W-1:0] rm_i,
    output logic signed [    CMB_R_W-1:0] rm_q,
    output logic        [CMB_POWER_W-1:0] power_a,
    output logic        [CMB_POWER_W-1:0] power_b,
    output logic        [      TAG_W-1:0] tag,
    output logic        [ CMB_LOG2_W-1:0] sub_ks,
    output logic        [ CMB_LOG2_W-1:0] sub_kb
);

  localparam int QUEUE_DEPTH = 8;
  localparam int PAIR_POS_W = 12;
  localparam int SUB_POS_W = 8;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int PRODUCT_W = 2 * SAMPLE_W;
  localparam int VALUE_W = PRODUCT_W + 1;
  localparam int SUM_W = VALUE_W + 12;
  localparam int POWER_SUM_W = VALUE_W + 19;

  typedef enum logic [1:0] {
    SLOT_R0    = 2'd0,
    SLOT_LATE  = 2'd1,
    SLOT_EARLY = 2'd2,
    SLOT_POWER = 2'd3
  } slot_e;

  typedef struct packed {
    logic [CMB_LOG2_W-1:0] ks;
    logic [CMB_LOG2_W-1:0] kb;
    logic restart;
    logic first_sub;
    logic first_block;
    logic sub_zero;
    logic last_sub;
    logic last_block;
  } flags_t;

  typedef struct packed {
    bdg_sample_t      a;
    bdg_sample_t      b;
    flags_t           flags;
    logic [TAG_W-1:0] tag;
  } entry_t;

  typedef struct packed {
    logic             valid;
    slot_e            slot;
    flags_t           flags;
    logic [TAG_W-1:0] tag;
  } stage_t;

  // Position of the next pair
  logic        [ PAIR_POS_W-1:0] pair_pos;
  logic        [  SUB_POS_W-1:0] sub_pos;
  logic                          restart_pending;
  logic                          queue_full;
  logic                          accept;
  logic                          restart_now;
  logic        [ PAIR_POS_W-1:0] pair_pos_now;
  logic        [  SUB_POS_W-1:0] sub_pos_now;
  flags_t                        push_flags;

  // Queue
  entry_t                        queue           [QUEUE_DEPTH];
  logic        [      PTR_W-1:0] write_ptr;
  logic        [      PTR_W-1:0] read_ptr;
  logic        [        PTR_W:0] count;
  logic                          pop;

  // Pair under multiplication
  logic                          busy;
  slot_e                         slot;
  entry_t                        current;
  bdg_sample_t                   previous_a;
  bdg_sample_t                   previous_b;
  bdg_sample_t                   last_a;
  bdg_sample_t                   last_b;

  // Multiplier pipeline
  logic signed [   SAMPLE_W-1:0] operand_x       [          4];
  logic signed [   SAMPLE_W-1:0] operand_y       [          4];
  logic signed [  PRODUCT_W-1:0] products        [          4];
  stage_t                        stage1;
  logic signed [    VALUE_W-1:0] value_re;
  logic signed [    VALUE_W-1:0] value_im;
  stage_t                        stage2;

  // Sums
  logic signed [      SUM_W-1:0] sum_r0_i;
  logic signed [      SUM_W-1:0] sum_r0_q;
  logic signed [      SUM_W-1:0] sum_late_i;
  logic signed [      SUM_W-1:0] sum_late_q;
  logic signed [      SUM_W-1:0] sum_early_i;
  logic signed [      SUM_W-1:0] sum_early_q;
  logic        [POWER_SUM_W-1:0] sum_power_a;
  logic        [POWER_SUM_W-1:0] sum_power_b;
  logic                          emit;
  logic                          emit_first;
  logic                          emit_last;
  logic        [      TAG_W-1:0] emit_tag;
  logic        [   CMB_LOG2_W:0] power_shift;
  logic        [ CMB_LOG2_W-1:0] emit_ks;
  logic        [ CMB_LOG2_W-1:0] emit_kb;
  logic        [ CMB_LOG2_W-1:0] block_ks;
  logic        [ CMB_LOG2_W-1:0] block_kb;

  // Numbering at the queue input
  assign queue_full = count == (PTR_W + 1)'(QUEUE_DEPTH);
  assign accept = push && !queue_full;
  assign restart_now = push_restart || restart_pending;
  assign pair_pos_now = restart_now ? '0 : pair_pos;
  assign sub_pos_now = restart_now ? '0 : sub_pos;

  always_comb begin
    push_flags.restart = restart_now;
    push_flags.first_sub = pair_pos_now == '0;
    push_flags.first_block = pair_pos_now == '0 && sub_pos_now == '0;
    push_flags.sub_zero = sub_pos_now == '0;
    push_flags.ks = push_flags.first_block ? ks_log2 : block_ks;
    push_flags.kb = push_flags.first_block ? kb_log2 : block_kb;
    push_flags.last_sub = pair_pos_now == PAIR_POS_W'((1 << push_flags.ks) - 1);
    push_flags.last_block = push_flags.last_sub && sub_pos_now == SUB_POS_W'((1 << push_flags.kb) - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_pos <= '0;
      sub_pos <= '0;
      restart_pending <= 1'b1;
      lost <= 1'b0;
      block_ks <= 4'd4;
      block_kb <= '0;
    end else begin
      lost <= push && queue_full;
      if (push && queue_full) begin
        restart_pending <= 1'b1;
      end else if (accept) begin
        restart_pending <= 1'b0;
        block_ks <= push_flags.ks;
        block_kb <= push_flags.kb;
        if (push_flags.last_sub) begin
          pair_pos <= '0;
          sub_pos  <= push_flags.last_block ? '0 : sub_pos_now + 1'b1;
        end else begin
          pair_pos <= pair_pos_now + 1'b1;
          sub_pos  <= sub_pos_now;
        end
      end
    end
  end

  // Queue
  assign pop = count != '0 && (!busy || slot == SLOT_POWER);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (accept) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + (PTR_W + 1)'(accept) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      queue[write_ptr] <= '{a: push_a, b: push_b, flags: push_flags, tag: push_tag};
    end
  end

  // Four slots per pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      slot   <= SLOT_R0;
      last_a <= '0;
      last_b <= '0;
    end else if (pop) begin
      busy   <= 1'b1;
      slot   <= SLOT_R0;
      last_a <= queue[read_ptr].a;
      last_b <= queue[read_ptr].b;
    end else if (busy) begin
      busy <= slot != SLOT_POWER;
      slot <= slot_e'(slot + 2'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      current <= queue[read_ptr];
      previous_a <= queue[read_ptr].flags.restart ? '0 : last_a;
      previous_b <= queue[read_ptr].flags.restart ? '0 : last_b;
    end
  end

  always_comb begin
    bdg_sample_t x;
    bdg_sample_t y;
    x = current.a;
    y = current.b;
    if (slot == SLOT_LATE) begin
      x = previous_a;
    end
    if (slot == SLOT_EARLY) begin
      y = previous_b;
    end
    if (slot == SLOT_POWER) begin
      operand_x = '{current.a.i, current.a.q, current.b.i, current.b.q};
      operand_y = '{current.a.i, current.a.q, current.b.i, current.b.q};
    end else begin
      operand_x = '{x.i, x.q, x.q, x.i};
      operand_y = '{y.i, y.q, y.i, y.q};
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < 4; m++) begin
      products[m] <= operand_x[m] * operand_y[m];
    end
    stage1.slot <= slot;
    stage1.flags <= current.flags;
    stage1.tag <= current.tag;
    value_re <= VALUE_W'(products[0]) + VALUE_W'(products[1]);
    if (stage1.slot == SLOT_POWER) begin
      value_im <= VALUE_W'(products[2]) + VALUE_W'(products[3]);
    end else begin
      value_im <= VALUE_W'(products[2]) - VALUE_W'(products[3]);
    end
    stage2.slot  <= stage1.slot;
    stage2.flags <= stage1.flags;
    stage2.tag   <= stage1.tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1.valid <= 1'b0;
      stage2.valid <= 1'b0;
    end else begin
      stage1.valid <= busy;
      stage2.valid <= stage1.valid;
    end
  end

  // Sums; the first pair of a sub-block or block loads instead of adding
  always_ff @(posedge clk) begin
    if (stage2.valid) begin
      case (stage2.slot)
        SLOT_R0: begin
          sum_r0_i <= (stage2.flags.first_sub ? '0 : sum_r0_i) + SUM_W'(value_re);
          sum_r0_q <= (stage2.flags.first_sub ? '0 : sum_r0_q) + SUM_W'(value_im);
        end
        SLOT_LATE: begin
          sum_late_i <= (stage2.flags.first_sub ? '0 : sum_late_i) + SUM_W'(value_re);
          sum_late_q <= (stage2.flags.first_sub ? '0 : sum_late_q) + SUM_W'(value_im);
        end
        SLOT_EARLY: begin
          sum_early_i <= (stage2.flags.first_sub ? '0 : sum_early_i) + SUM_W'(value_re);
          sum_early_q <= (stage2.flags.first_sub ? '0 : sum_early_q) + SUM_W'(value_im);
        end
        default: begin
          sum_power_a <= (stage2.flags.first_block ? '0 : sum_power_a)
              + POWER_SUM_W'(unsigned'(value_re));
          sum_power_b <= (stage2.flags.first_block ? '0 : sum_power_b)
              + POWER_SUM_W'(unsigned'(value_im));
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit <= 1'b0;
    end else begin
      emit <= stage2.valid && stage2.slot == SLOT_POWER && stage2.flags.last_sub;
    end
  end

  always_ff @(posedge clk) begin
    emit_first <= stage2.flags.sub_zero;
    emit_last  <= stage2.flags.last_block;
    emit_tag   <= stage2.tag;
    emit_ks    <= stage2.flags.ks;
    emit_kb    <= stage2.flags.kb;
  end

  // Scaled sub-block sums, one clock after the last power is in
  assign power_shift = (CMB_LOG2_W + 1)'(emit_ks) + (CMB_LOG2_W + 1)'(emit_kb);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sub_valid <= 1'b0;
    end else begin
      sub_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      sub_first <= emit_first;
      sub_last <= emit_last;
      tag <= emit_tag;
      sub_ks <= emit_ks;
      sub_kb <= emit_kb;
      r0_i <= 25'(sum_r0_i >>> emit_ks);
      r0_q <= 25'(sum_r0_q >>> emit_ks);
      rp_i <= 25'(sum_late_i >>> emit_ks);
      rp_q <= 25'(sum_late_q >>> emit_ks);
      rm_i <= 25'(sum_early_i >>> emit_ks);
      rm_q <= 25'(sum_early_q >>> emit_ks);
      power_a <= 24'(sum_power_a >> power_shift);
      power_b <= 24'(sum_power_b >> power_shift);
    end
  end

endmodule
