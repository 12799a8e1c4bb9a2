// Carrier loop handshake and invariant checks
module bdg_pll_chk
  import bdg_pkg::*;
#(
    parameter int QUEUE_DEPTH = 16,
    parameter int FIFO_DEPTH  = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_valid,
    input logic                                in_ready,
    input logic                                in_desc_valid,
    input logic                                in_desc_ready,
    input logic                                out_valid,
    input logic                                out_ready,
    input bdg_symbol_t                         out_data,
    input logic                                out_desc_valid,
    input logic                                out_desc_ready,
    input bdg_desc_t                           out_desc,
    input logic                                hdr_valid,
    input logic                                hdr_ready,
    input logic        [       BURST_ID_W-1:0] hdr_burst_id,
    input logic        [       BURST_ID_W-1:0] burst_id,
    input logic        [$clog2(QUEUE_DEPTH):0] queue_count,
    input logic        [ $clog2(FIFO_DEPTH):0] fifo_count,
    input logic                                fifo_push,
    input logic                                fifo_pop,

    // PM mode
    input logic              start,
    input logic              pm,
    input logic        [5:0] two_n,
    input logic              reach_one,
    input logic              accept,
    input logic              chip_last,
    input logic              regroup_next,
    input logic              group_decided,
    input logic signed [2:0] group_offset,
    input logic        [1:0] pm_measured,
    input logic        [1:0] measured,
    input logic              group_slip,
    input logic              arm_close,
    input logic              arm_valid,
    input logic              arms_busy,

    // PM carrier check and data sign
    input logic       check_wait,
    input logic       check_decided,
    input logic       side_check,
    input logic       side_flip,
    input logic       side_data_flip,
    input logic       side_search_negate,
    input logic       side_corr_window,
    input logic       side_corr_uw,
    input logic       side_corr_first,
    input logic       side_corr_last,
    input logic [1:0] side_rot,
    input logic [1:0] nco_quarters
);

  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1;

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_out_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && !out_desc_ready |=> out_desc_valid && $stable(
      out_desc
  ));
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !in_ready && !in_desc_ready && !out_valid && !out_desc_valid && !hdr_ready);
  a_hdr_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid && hdr_ready |-> hdr_burst_id == burst_id);
  a_end_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && out_desc.kind == DESC_END |-> !out_valid);
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(in_valid && in_ready && in_desc_valid && in_desc_ready));

  // Error queue holds at most the loop delay plus the symbols in flight
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fifo_push && !fifo_pop && fifo_count == FIFO_COUNT_W'(FIFO_DEPTH)));
  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_pop && fifo_count == '0));

  // PM chip counting, one symbol of 2N chips or a regrouped one of 2N + offset
  logic [6:0] chips_taken;
  logic symbol_regrouped;
  logic [6:0] symbol_chips;
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      chips_taken <= '0;
      symbol_regrouped <= 1'b0;
    end else if (accept) begin
      if (chips_taken == '0) symbol_regrouped <= regroup_next;
      chips_taken <= chip_last ? '0 : chips_taken + 7'd1;
    end
  end
  assign symbol_chips = 7'(two_n) + ((chips_taken == '0 ? regroup_next : symbol_regrouped)
      ? 7'(group_offset) : 7'd0);

  a_psk_symbol_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !pm && accept |-> chip_last);
  a_pm_symbol_chips :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm && accept && chip_last |-> chips_taken + 7'd1 == symbol_chips);
  a_pm_regroup_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm && accept && regroup_next |-> group_decided);
  a_pm_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_decided |-> group_offset >= -3'sd2 && group_offset <= 3'sd2);
  a_pm_offset_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_decided && reach_one |-> group_offset >= -3'sd1 && group_offset <= 3'sd1);
  a_pm_half_turn_only :
  assert property (@(posedge clk) disable iff (!rst_n) pm_measured[0] == 1'b0);
  a_pm_no_quarter_turn :
  assert property (@(posedge clk) disable iff (!rst_n) pm |-> measured == 2'd0);
  a_pm_slip_in_pm :
  assert property (@(posedge clk) disable iff (!rst_n) group_slip |-> pm);

  // PM symbols past their last derotated chip and not yet out of the arms
  logic [2:0] arm_symbols;
  always_ff @(posedge clk) begin
    if (!rst_n || start) arm_symbols <= '0;
    else arm_symbols <= arm_symbols + 3'(arm_close) - 3'(arm_valid);
  end

  a_pm_one_symbol_out :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> arm_symbols != '0);
  a_pm_arms_busy :
  assert property (@(posedge clk) disable iff (!rst_n) arms_busy == (arm_symbols != '0));

  // Carrier check: decided once per burst, before symbol 64 is taken
  a_pm_check_waits :
  assert property (@(posedge clk) disable iff (!rst_n) check_wait |-> !accept);
  a_pm_turn_after_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && side_rot != 2'd0 |-> pm && check_decided && side_rot == pm_measured);
  a_pm_check_before_decided :
  assert property (@(posedge clk) disable iff (!rst_n) accept && side_check |-> !check_decided);
  a_pm_check_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(check_decided) |-> $past(start));
  a_pm_search_negate_turned :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && side_search_negate |-> pm_measured == 2'd2 && nco_quarters == 2'd2);

  // The data sign changes only at the first chip of a regrouped symbol
  logic data_sign_seen;
  always_ff @(posedge clk) begin
    if (!rst_n || start) data_sign_seen <= 1'b0;
    else if (accept) data_sign_seen <= side_data_flip;
  end

  a_pm_data_sign_at_regroup :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !regroup_next |-> side_data_flip == data_sign_seen);

  // PM lock windows lie on header and payload symbols only
  a_pm_lock_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm && accept |-> !side_corr_uw && (side_corr_window || !(side_corr_first || side_corr_last)));

  // No PM mark reaches a PSK symbol
  a_psk_no_pm_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pm && accept |-> !side_check && !side_flip && !side_data_flip && !side_search_negate
        && !side_corr_window && side_rot == 2'd0);

endmodule
