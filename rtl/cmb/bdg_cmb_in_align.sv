// Beat counts of both ports and the alignment of B to A. A mark waits up to
// 64 clocks for its partner on the other port. While B is unaligned the
// first pair sets B's index offset, and while it is aligned every pair must
// agree with it and the two write counts must stay within 64 beats.
module bdg_cmb_in_align
  import bdg_pkg::*;
#(
    parameter int INDEX_W = 32,
    parameter int SAT_W   = 17
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic a_beat,
    input logic a_mark,
    input logic b_beat,
    input logic b_mark,

    output logic [INDEX_W-1:0] a_count,
    output logic [INDEX_W-1:0] b_count,
    output logic [  SAT_W-1:0] a_count_sat,
    output logic [  SAT_W-1:0] b_count_sat,
    output logic               aligned,
    output logic [INDEX_W-1:0] offset,
    output logic               align_err
);

  localparam int WAIT = 64;
  localparam int AGE_W = $clog2(WAIT + 1);
  localparam int DRIFT = 64;

  // Beat counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_count <= '0;
      b_count <= '0;
      a_count_sat <= '0;
      b_count_sat <= '0;
    end else begin
      if (a_beat) begin
        a_count <= a_count + 1'b1;
        if (!a_count_sat[SAT_W-1]) begin
          a_count_sat <= a_count_sat + 1'b1;
        end
      end
      if (b_beat) begin
        b_count <= b_count + 1'b1;
        if (!b_count_sat[SAT_W-1]) begin
          b_count_sat <= b_count_sat + 1'b1;
        end
      end
    end
  end

  // Pending marks
  logic a_pending;
  logic b_pending;
  logic [INDEX_W-1:0] a_pending_index;
  logic [INDEX_W-1:0] b_pending_index;
  logic [AGE_W-1:0] a_age;
  logic [AGE_W-1:0] b_age;

  logic a_new;
  logic b_new;
  logic pair_with_a;
  logic pair_with_b;
  logic pair_same;
  logic pair;
  logic [INDEX_W-1:0] pair_a_index;
  logic [INDEX_W-1:0] pair_b_index;
  logic a_left;
  logic b_left;
  logic a_expire;
  logic b_expire;

  always_comb begin
    a_new = a_beat && a_mark;
    b_new = b_beat && b_mark;
    pair_with_a = b_new && a_pending;
    pair_with_b = a_new && b_pending;
    pair_same = a_new && b_new && !a_pending && !b_pending;
    pair = pair_with_a || pair_with_b || pair_same;
    pair_a_index = pair_with_a ? a_pending_index : a_count;
    pair_b_index = pair_with_b ? b_pending_index : b_count;
    a_left = a_new && !pair_with_b && !pair_same;
    b_left = b_new && !pair_with_a && !pair_same;
    a_expire = a_pending && a_age == AGE_W'(WAIT) && !pair_with_a;
    b_expire = b_pending && b_age == AGE_W'(WAIT) && !pair_with_b;
  end

  // Errors while aligned
  logic [INDEX_W-1:0] drift;
  logic drift_bad;
  logic mismatch;
  logic lapse;
  logic crowd;
  logic error;

  always_comb begin
    drift = (b_count + INDEX_W'(b_beat) + offset) - (a_count + INDEX_W'(a_beat));
    drift_bad = $signed(drift) > DRIFT || $signed(drift) < -DRIFT;
    mismatch = pair && pair_a_index != pair_b_index + offset;
    lapse = a_expire || b_expire;
    crowd = (a_left && a_pending && !pair_with_a) || (b_left && b_pending && !pair_with_b);
    error = enable && aligned && (drift_bad || mismatch || lapse || crowd);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aligned <= 1'b0;
      align_err <= 1'b0;
      a_pending <= 1'b0;
      b_pending <= 1'b0;
      offset <= '0;
    end else begin
      align_err <= error;
      if (!enable || error) begin
        aligned   <= 1'b0;
        a_pending <= 1'b0;
        b_pending <= 1'b0;
      end else begin
        if (pair && !aligned) begin
          aligned <= 1'b1;
          offset  <= pair_a_index - pair_b_index;
        end

        // A side: consumed, expired, replaced or kept
        if (a_left && (!a_pending || pair_with_a)) begin
          a_pending <= 1'b1;
        end else if (pair_with_a || a_expire) begin
          a_pending <= 1'b0;
        end
        if (b_left && (!b_pending || pair_with_b)) begin
          b_pending <= 1'b1;
        end else if (pair_with_b || b_expire) begin
          b_pending <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_left && (!a_pending || pair_with_a)) begin
      a_pending_index <= a_count;
      a_age <= AGE_W'(1);
    end else if (a_pending) begin
      a_age <= a_age + 1'b1;
    end
    if (b_left && (!b_pending || pair_with_b)) begin
      b_pending_index <= b_count;
      b_age <= AGE_W'(1);
    end else if (b_pending) begin
      b_age <= b_age + 1'b1;
    end
  end

endmodule
