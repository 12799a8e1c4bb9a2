// Timing unit handshake and invariant checks
module bdg_tim_chk
  import bdg_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               in_desc_valid,
    input logic               in_desc_ready,
    input logic               out_valid,
    input logic               out_ready,
    input bdg_symbol_t        out_data,
    input logic               out_desc_valid,
    input logic               out_desc_ready,
    input bdg_desc_t          out_desc,
    input logic        [ 4:0] fifo_count,
    input logic        [ 4:0] queue_count,
    input logic        [ 1:0] period_count,
    input logic        [34:0] period,
    input logic               ontime_fire,
    input logic               ontime_due,
    input logic               ontime_valid,
    input logic        [ 2:0] mid_wait,
    input logic               mid_fire,
    input logic               mid_due,
    input logic               burst_idle,
    input logic               burst_start,
    input logic               error_valid,
    input logic               head_valid,
    input logic        [ 3:0] periods_made,
    input logic signed [31:0] integrator,
    input logic               gain_valid,
    input logic               gain_current
);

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
    !rst_n |-> !in_ready && !in_desc_ready && !out_valid && !out_desc_valid);
  a_end_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_desc_valid && out_desc.kind == DESC_END |-> !out_valid);
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(in_valid && in_ready && in_desc_valid && in_desc_ready));

  // Buffers never overflow, and an instant never fires without its period
  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(ontime_valid && fifo_count == 5'd16));
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 5'd16);
  a_period_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ontime_fire |-> period_count != 2'd0);
  a_period_floor :
  assert property (@(posedge clk) disable iff (!rst_n) ontime_fire |-> period[34:32] != 3'd0);
  a_period_bound :
  assert property (@(posedge clk) disable iff (!rst_n) period_count <= 2'd2);
  a_due_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    ontime_due && period_count == 2'd0 |-> !in_ready);

  // The registered gain mantissas match the START descriptor wherever an
  // error meets them
  a_gain_current :
  assert property (@(posedge clk) disable iff (!rst_n) gain_valid |-> gain_current);

  // Midpoint countdown
  a_mid_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mid_wait <= 3'd4);
  a_mid_wait_start :
  assert property (@(posedge clk) disable iff (!rst_n) burst_start |-> mid_wait == '0);
  a_mid_before_ontime :
  assert property (@(posedge clk) disable iff (!rst_n) ontime_fire |-> mid_wait <= 3'd1);

  // Midpoints launched against on-time instants. When instant k+1 fires, the
  // midpoint between k and k+1 must have been launched already or go now from
  // the countdown, so that it leaves the engine no later than symbol k+1.
  logic [1:0] mid_owed;
  always_ff @(posedge clk) begin
    if (!rst_n || burst_idle) mid_owed <= '0;
    else mid_owed <= mid_owed + 2'(ontime_fire) - 2'(mid_fire);
  end

  a_mid_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mid_owed <= 2'd1);
  a_mid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ontime_fire |-> mid_owed == '0 || mid_due);
  a_mid_due_owed :
  assert property (@(posedge clk) disable iff (!rst_n) mid_due |-> mid_owed == 2'd1 && mid_fire);

  // Loop state at START
  a_seeded_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_start |-> queue_count == '0 && !head_valid && !error_valid && period_count == '0 &&
      periods_made == '0 && integrator == '0);

  // Symbols of this burst still in the detector. A loop error with none
  // pending was made from a symbol of an earlier burst.
  logic [3:0] detector_pending;
  always_ff @(posedge clk) begin
    if (!rst_n || burst_idle) detector_pending <= '0;
    else detector_pending <= detector_pending + 4'(ontime_valid) - 4'(error_valid);
  end

  a_error_of_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_valid && !burst_idle |-> detector_pending != '0);
  a_detector_depth :
  assert property (@(posedge clk) disable iff (!rst_n) detector_pending <= 4'd6);

endmodule
