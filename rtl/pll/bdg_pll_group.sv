// Chip-grouping search of the carrier loop in PM mode. Over the marked
// preamble or unique-word symbols it forms the data arm at chip offsets -2 to
// +2 from a short chip history, two chips behind the input, and correlates
// each with the known bits. After the last marked symbol it picks the best
// offset, by |Re| + |Im| over the preamble and by the signed real part of the
// turned data arm at a unique word, and hands it to the burst layout, which
// regroups the next-but-one symbol. The preamble is searched at its middle and
// again at its end, where the first half's sums are carried over to the new
// grouping. The preamble searches see the chips without the carrier check's
// half turn, and the sign of the chosen correlation against the check's sets
// the data sign. A nonzero choice at a unique word is a slip.
module bdg_pll_group
  import bdg_pkg::*;
  import bdg_pll_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic [SCALE_W-1:0] scale,
    input logic               reach_one,
    input logic               half_turn,

    // Derotated chip
    input logic                       z_valid,
    input logic signed [SYMBOL_W-1:0] z_i,
    input logic signed [SYMBOL_W-1:0] z_q,
    input side_t                      z_side,

    output logic                       decided,
    output logic signed [OFFSET_W-1:0] offset,
    output logic                       data_sign,
    output logic                       slip,
    output logic                       busy
);

  localparam int HISTORY = 2 * REACH;
  localparam int SCAN_W = 3;
  localparam int Q_W = METRIC_W + 1;
  localparam int SCORE_W = METRIC_W + 2;

  function automatic logic signed [SYMBOL_W-1:0] scale_arm(logic signed [ARM_W-1:0] value,
                                                           logic [SCALE_W-1:0] shift);
    logic signed [ARM_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > ARM_W'(32767)) return 16'sd32767;
    if (shifted < -ARM_W'(32768)) return -16'sd32768;
    return SYMBOL_W'(shifted);
  endfunction

  // Ones' complement magnitude. The missing one of a negative value is added
  // with the score, so the scan's mux is not followed by a carry chain.
  function automatic logic [Q_W-1:0] inverted(logic signed [METRIC_W-1:0] value);
    return Q_W'(value[METRIC_W-2:0] ^ {(METRIC_W - 1) {value[METRIC_W-1]}});
  endfunction

  // Scan order 0, -1, +1, -2, +2, the slots holding offsets -2 to +2
  function automatic logic signed [OFFSET_W-1:0] scan_offset(logic [SCAN_W-1:0] index);
    case (index)
      3'd0: return 3'sd0;
      3'd1: return -3'sd1;
      3'd2: return 3'sd1;
      3'd3: return -3'sd2;
      default: return 3'sd2;
    endcase
  endfunction

  // Chip history, the sides two chips deep
  logic signed [SYMBOL_W-1:0] hist_i[HISTORY];
  logic signed [SYMBOL_W-1:0] hist_q[HISTORY];
  logic [HISTORY-1:0] hist_negate;
  side_t side_hist[2];
  /* verilator lint_off UNUSEDSIGNAL */
  // The chip side is carried whole, and only its chip and search marks are read
  side_t control;
  /* verilator lint_on UNUSEDSIGNAL */
  assign control = side_hist[1];

  logic signed [SYMBOL_W-1:0] tap_i[OFFSETS];
  logic signed [SYMBOL_W-1:0] tap_q[OFFSETS];
  logic [OFFSETS-1:0] tap_negate;
  always_comb begin
    tap_i[OFFSETS-1] = z_i;
    tap_q[OFFSETS-1] = z_q;
    tap_negate[OFFSETS-1] = z_side.search_negate;
    for (int j = 0; j < OFFSETS - 1; j++) begin
      tap_i[j] = hist_i[HISTORY-1-j];
      tap_q[j] = hist_q[HISTORY-1-j];
      tap_negate[j] = hist_negate[HISTORY-1-j];
    end
  end

  // A tap is subtracted on an odd chip, and once more negated when the NCO
  // had taken the check's half turn
  logic [OFFSETS-1:0] tap_subtract;
  assign tap_subtract = {OFFSETS{control.chip_odd}} ^ tap_negate;

  logic signed [ARM_W-1:0] arm_i[OFFSETS];
  logic signed [ARM_W-1:0] arm_q[OFFSETS];
  logic closed;
  logic closed_known;
  logic closed_last;
  logic closed_half;
  logic closed_uw;

  logic corr_valid;
  logic corr_known;
  logic corr_last;
  logic corr_half;
  logic corr_uw;
  logic signed [SYMBOL_W-1:0] corr_d_i[OFFSETS];
  logic signed [SYMBOL_W-1:0] corr_d_q[OFFSETS];

  // Correlations, and the offsets that the final preamble search may choose
  logic signed [METRIC_W-1:0] metric_i[OFFSETS];
  logic signed [METRIC_W-1:0] metric_q[OFFSETS];
  logic [OFFSETS-1:0] candidate;

  // First half's sums moved to the new grouping
  logic shifting;
  logic [OFFSETS-1:0] shift_candidate;
  always_comb begin
    for (int j = 0; j < OFFSETS; j++) begin
      if (reach_one) shift_candidate[j] = (j + 32'(offset) >= 1) && (j + 32'(offset) < OFFSETS - 1);
      else shift_candidate[j] = (j + 32'(offset) >= 0) && (j + 32'(offset) < OFFSETS);
    end
  end

  // Scan of the offsets
  logic scanning;
  logic scan_half;
  logic scan_uw;
  logic [SCAN_W-1:0] scan_index;
  logic [SCAN_W-1:0] scan_count;
  logic signed [METRIC_W-1:0] scan_metric_i;
  logic signed [METRIC_W-1:0] scan_metric_q;
  logic scan_candidate;
  always_comb begin
    case (scan_index)
      3'd0: begin
        scan_metric_i  = metric_i[2];
        scan_metric_q  = metric_q[2];
        scan_candidate = candidate[2];
      end
      3'd1: begin
        scan_metric_i  = metric_i[1];
        scan_metric_q  = metric_q[1];
        scan_candidate = candidate[1];
      end
      3'd2: begin
        scan_metric_i  = metric_i[3];
        scan_metric_q  = metric_q[3];
        scan_candidate = candidate[3];
      end
      3'd3: begin
        scan_metric_i  = metric_i[0];
        scan_metric_q  = metric_q[0];
        scan_candidate = candidate[0];
      end
      default: begin
        scan_metric_i  = metric_i[4];
        scan_metric_q  = metric_q[4];
        scan_candidate = candidate[4];
      end
    endcase
  end

  logic abs_valid;
  logic abs_first;
  logic abs_last;
  logic abs_candidate;
  logic signed [OFFSET_W-1:0] abs_offset;
  logic [Q_W-1:0] abs_i;
  logic [Q_W-1:0] abs_q;
  logic abs_i_carry;
  logic abs_q_carry;
  // The real part of the turned data arm is the quadrature rail of the metric
  logic signed [METRIC_W-1:0] abs_real;

  logic sum_valid;
  logic sum_first;
  logic sum_last;
  logic sum_candidate;
  logic signed [OFFSET_W-1:0] sum_offset;
  logic signed [SCORE_W-1:0] sum_score;
  logic sum_negative;

  logic signed [SCORE_W-1:0] best;
  logic signed [OFFSET_W-1:0] best_offset;
  logic best_negative;
  logic better;
  logic signed [OFFSET_W-1:0] chosen;
  logic chosen_negative;
  assign better = sum_first || (sum_candidate && sum_score > best);
  assign chosen = better ? sum_offset : best_offset;
  assign chosen_negative = better ? sum_negative : best_negative;

  assign busy = closed || corr_valid || scanning || abs_valid || sum_valid || shifting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < HISTORY; h++) begin
        hist_i[h] <= '0;
        hist_q[h] <= '0;
      end
      hist_negate  <= '0;
      side_hist[0] <= '0;
      side_hist[1] <= '0;
      for (int j = 0; j < OFFSETS; j++) begin
        arm_i[j] <= '0;
        arm_q[j] <= '0;
        corr_d_i[j] <= '0;
        corr_d_q[j] <= '0;
        metric_i[j] <= '0;
        metric_q[j] <= '0;
      end
      closed <= 1'b0;
      closed_known <= 1'b0;
      closed_last <= 1'b0;
      closed_half <= 1'b0;
      closed_uw <= 1'b0;
      corr_valid <= 1'b0;
      corr_known <= 1'b0;
      corr_last <= 1'b0;
      corr_half <= 1'b0;
      corr_uw <= 1'b0;
      candidate <= '1;
      shifting <= 1'b0;
      scanning <= 1'b0;
      scan_half <= 1'b0;
      scan_uw <= 1'b0;
      scan_index <= '0;
      scan_count <= '0;
      abs_valid <= 1'b0;
      abs_first <= 1'b0;
      abs_last <= 1'b0;
      abs_candidate <= 1'b0;
      abs_offset <= '0;
      abs_i <= '0;
      abs_q <= '0;
      abs_i_carry <= 1'b0;
      abs_q_carry <= 1'b0;
      abs_real <= '0;
      sum_valid <= 1'b0;
      sum_first <= 1'b0;
      sum_last <= 1'b0;
      sum_candidate <= 1'b0;
      sum_offset <= '0;
      sum_score <= '0;
      sum_negative <= 1'b0;
      best <= '0;
      best_offset <= '0;
      best_negative <= 1'b0;
      decided <= 1'b0;
      offset <= '0;
      data_sign <= 1'b0;
      slip <= 1'b0;
    end else if (start) begin
      side_hist[0] <= '0;
      side_hist[1] <= '0;
      for (int j = 0; j < OFFSETS; j++) begin
        metric_i[j] <= '0;
        metric_q[j] <= '0;
      end
      candidate <= '1;
      shifting <= 1'b0;
      closed <= 1'b0;
      corr_valid <= 1'b0;
      scanning <= 1'b0;
      abs_valid <= 1'b0;
      sum_valid <= 1'b0;
      decided <= 1'b0;
      offset <= '0;
      data_sign <= 1'b0;
      slip <= 1'b0;
    end else begin
      // History and data arms at every offset
      closed <= 1'b0;
      if (z_valid) begin
        hist_i[0]   <= z_i;
        hist_q[0]   <= z_q;
        hist_negate <= {hist_negate[HISTORY-2:0], z_side.search_negate};
        for (int h = 1; h < HISTORY; h++) begin
          hist_i[h] <= hist_i[h-1];
          hist_q[h] <= hist_q[h-1];
        end
        side_hist[0] <= z_side;
        side_hist[1] <= side_hist[0];
        if (control.search) begin
          for (int j = 0; j < OFFSETS; j++) begin
            if (control.chip_first) begin
              arm_i[j] <= tap_subtract[j] ? -ARM_W'(tap_i[j]) : ARM_W'(tap_i[j]);
              arm_q[j] <= tap_subtract[j] ? -ARM_W'(tap_q[j]) : ARM_W'(tap_q[j]);
            end else begin
              arm_i[j] <= arm_i[j] + (tap_subtract[j] ? -ARM_W'(tap_i[j]) : ARM_W'(tap_i[j]));
              arm_q[j] <= arm_q[j] + (tap_subtract[j] ? -ARM_W'(tap_q[j]) : ARM_W'(tap_q[j]));
            end
          end
          closed <= control.chip_last;
          closed_known <= control.known;
          closed_last <= control.search_last;
          closed_half <= control.search_half;
          closed_uw <= control.search_uw;
        end
      end

      // Scaled arms
      corr_valid <= closed;
      corr_known <= closed_known;
      corr_last  <= closed_last;
      corr_half  <= closed_half;
      corr_uw    <= closed_uw;
      for (int j = 0; j < OFFSETS; j++) begin
        corr_d_i[j] <= scale_arm(arm_i[j], scale);
        corr_d_q[j] <= scale_arm(arm_q[j], scale);
      end

      // Correlations with the known bits, a new search clearing the last choice
      if (corr_valid) begin
        decided <= 1'b0;
        for (int j = 0; j < OFFSETS; j++) begin
          metric_i[j] <= metric_i[j]
              + (corr_known ? -METRIC_W'(corr_d_i[j]) : METRIC_W'(corr_d_i[j]));
          metric_q[j] <= metric_q[j]
              + (corr_known ? -METRIC_W'(corr_d_q[j]) : METRIC_W'(corr_d_q[j]));
        end
      end

      // Scan: magnitudes, the score, the comparison
      if (corr_valid && corr_last) begin
        scanning <= 1'b1;
        scan_half <= corr_half;
        scan_uw <= corr_uw;
        scan_index <= '0;
        scan_count <= (corr_uw || reach_one) ? SCAN_W'(3) : SCAN_W'(OFFSETS);
      end else if (scanning) begin
        scan_index <= scan_index + SCAN_W'(1);
        if (scan_index == scan_count - SCAN_W'(1)) scanning <= 1'b0;
      end

      abs_valid <= scanning;
      abs_first <= scan_index == '0;
      abs_last <= scan_index == scan_count - SCAN_W'(1);
      abs_candidate <= scan_candidate;
      abs_offset <= scan_offset(scan_index);
      abs_i <= inverted(scan_metric_i);
      abs_q <= inverted(scan_metric_q);
      abs_i_carry <= scan_metric_i[METRIC_W-1];
      abs_q_carry <= scan_metric_q[METRIC_W-1];
      abs_real <= scan_metric_q;

      sum_valid <= abs_valid;
      sum_first <= abs_first;
      sum_last <= abs_last;
      sum_candidate <= abs_candidate;
      sum_offset <= abs_offset;
      sum_score     <= scan_uw ? SCORE_W'(abs_real)
          : SCORE_W'({1'b0, abs_i + abs_q + Q_W'(abs_i_carry) + Q_W'(abs_q_carry)});
      sum_negative <= abs_real[METRIC_W-1];

      slip <= 1'b0;
      if (sum_valid) begin
        if (better) begin
          best <= sum_score;
          best_offset <= sum_offset;
          best_negative <= sum_negative;
        end
        if (sum_last) begin
          decided <= 1'b1;
          offset  <= chosen;
          if (scan_uw) begin
            slip <= chosen != '0;
            data_sign <= 1'b0;
          end else begin
            data_sign <= chosen_negative ^ half_turn;
          end
          if (!scan_half) begin
            candidate <= '1;
            for (int j = 0; j < OFFSETS; j++) begin
              metric_i[j] <= '0;
              metric_q[j] <= '0;
            end
          end
        end
      end

      // The middle search keeps its sums, a clock later, at the offsets of the
      // new grouping. No chip of the second half reaches them before then.
      shifting <= sum_valid && sum_last && scan_half;
      if (shifting) begin
        candidate <= shift_candidate;
        for (int j = 0; j < OFFSETS; j++) begin
          metric_i[j] <= '0;
          metric_q[j] <= '0;
          for (int k = 0; k < OFFSETS; k++) begin
            if (shift_candidate[j] && k == j + 32'(offset)) begin
              metric_i[j] <= metric_i[k];
              metric_q[j] <= metric_q[k];
            end
          end
        end
      end
    end
  end

endmodule
