// 64-bit time counter with PPS alignment. The counter is split into two
// 32-bit halves, and the upper half steps on a wrap flag registered one clock
// ahead, so no carry crosses the halves in one clock. The PPS input is
// synchronized and edge detected; an armed edge loads the counter with the
// software value plus the detection latency, and every edge records the
// counter as it was when the pulse was first sampled.
module bdg_ctl_time
  import bdg_pkg::*;
  import bdg_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pps,

    // Register writes, mask already expanded from the strobes
    input logic              load_lo_wr,
    input logic              load_hi_wr,
    input logic              arm_wr,
    input logic [WORD_W-1:0] wr_data,
    input logic [WORD_W-1:0] wr_mask,

    output logic [TIME_W-1:0] time_now,
    output logic [TIME_W-1:0] pps_load,
    output logic              pps_armed,
    output logic [TIME_W-1:0] pps_last,
    output logic              pps_event
);

  // The counter runs as two halves with a registered carry
  localparam int HALF_W = TIME_W / 2;
  localparam logic [HALF_W-1:0] ALL_ONES = '1;

  logic [HALF_W-1:0] time_lo;
  logic [HALF_W-1:0] time_hi;
  logic              lo_wraps;

  logic              pps_sync;
  logic              pps_delayed;
  logic              pps_edge;

  logic [  HALF_W:0] target_lo;
  logic [HALF_W-1:0] target_hi;

  logic [TIME_W-1:0] edge_time;
  logic              edge_valid;
  logic [  HALF_W:0] last_lo;
  logic [HALF_W-1:0] last_hi;
  logic              last_valid;

  logic              load_now;

  assign time_now  = {time_hi, time_lo};
  assign pps_event = last_valid;

  // PPS synchronizer and registered edge detect
  bdg_sync #(
      .STAGES(3)
  ) u_pps_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pps),
      .q    (pps_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pps_delayed <= 1'b0;
      pps_edge <= 1'b0;
    end else begin
      pps_delayed <= pps_sync;
      pps_edge <= pps_sync && !pps_delayed;
    end
  end

  assign load_now = pps_edge && pps_armed;

  // Load target, PPS_LOAD plus the latency, settles two clocks after a write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_lo <= '0;
      target_hi <= '0;
    end else begin
      target_lo <= {1'b0, pps_load[0+:HALF_W]} + (HALF_W + 1)'(PPS_LATENCY);
      target_hi <= pps_load[HALF_W+:HALF_W] + HALF_W'(target_lo[HALF_W]);
    end
  end

  // Counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_lo  <= '0;
      time_hi  <= '0;
      lo_wraps <= 1'b0;
    end else if (load_now) begin
      time_lo  <= target_lo[HALF_W-1:0];
      time_hi  <= target_hi;
      lo_wraps <= target_lo[HALF_W-1:0] == ALL_ONES;
    end else begin
      time_lo  <= time_lo + HALF_W'(1);
      time_hi  <= time_hi + HALF_W'(lo_wraps);
      lo_wraps <= time_lo == ALL_ONES - HALF_W'(1);
    end
  end

  // Software registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pps_load  <= '0;
      pps_armed <= 1'b0;
    end else begin
      if (load_lo_wr) begin
        pps_load[0+:HALF_W] <= (pps_load[0+:HALF_W] & ~wr_mask) | (wr_data & wr_mask);
      end
      if (load_hi_wr) begin
        pps_load[HALF_W+:HALF_W] <= (pps_load[HALF_W+:HALF_W] & ~wr_mask) | (wr_data & wr_mask);
      end

      // A write of arm in the load clock wins over the clear
      if (arm_wr && wr_mask[0]) begin
        pps_armed <= wr_data[0];
      end else if (load_now) begin
        pps_armed <= 1'b0;
      end
    end
  end

  // Counter at the first sample: three clocks before the edge flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_valid <= 1'b0;
      edge_time <= '0;
      last_valid <= 1'b0;
      last_lo <= '0;
      last_hi <= '0;
      pps_last <= '0;
    end else begin
      edge_valid <= pps_edge;
      if (pps_edge) begin
        edge_time <= time_now;
      end

      last_valid <= edge_valid;
      if (edge_valid) begin
        last_lo <= {1'b0, edge_time[0+:HALF_W]} - (HALF_W + 1)'(PPS_LATENCY - 1);
        last_hi <= edge_time[HALF_W+:HALF_W];
      end

      if (last_valid) begin
        pps_last <= {last_hi - HALF_W'(last_lo[HALF_W]), last_lo[HALF_W-1:0]};
      end
    end
  end

endmodule
