// Event counters, page in-flight counts and the dropped-burst count. Chain
// events are taken only while the chain was out of reset in the clock before,
// and the first clock of a receive reset moves the in-flight counts into the
// dropped count.
module bdg_ctl_count
  import bdg_pkg::*;
  import bdg_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rx_live,

    bdg_evt_if.ctl evt,

    input logic take,
    input logic take_page,
    input logic take_opened,
    input logic take_missed,

    output logic [   COUNT_W-1:0] cnt_opened,
    output logic [   COUNT_W-1:0] cnt_missed,
    output logic [   COUNT_W-1:0] cnt_detected,
    output logic [   COUNT_W-1:0] cnt_frames,
    output logic [   COUNT_W-1:0] cnt_crc_fail,
    output logic [   COUNT_W-1:0] cnt_parity_fail,
    output logic [   COUNT_W-1:0] cnt_overrun,
    output logic [   COUNT_W-1:0] cnt_dropped,
    output logic [   COUNT_W-1:0] cnt_status,
    output logic [INFLIGHT_W-1:0] inflight       [MODCOD_PAGES],
    output logic                  overrun_event
);

  logic                status_event;
  logic [INFLIGHT_W:0] drop_sum;
  logic                drop_add;

  assign status_event  = rx_live && evt.status;
  assign overrun_event = rx_live && evt.overrun;

  // Event counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_opened <= '0;
      cnt_missed <= '0;
      cnt_detected <= '0;
      cnt_frames <= '0;
      cnt_crc_fail <= '0;
      cnt_parity_fail <= '0;
      cnt_overrun <= '0;
      cnt_status <= '0;
    end else begin
      // The events only enable the counts, so a late event never enters a
      // carry chain
      if (take_opened) begin
        cnt_opened <= cnt_opened + COUNT_W'(1);
      end
      if (take_missed) begin
        cnt_missed <= cnt_missed + COUNT_W'(1);
      end
      if (rx_live && evt.detected) begin
        cnt_detected <= cnt_detected + COUNT_W'(1);
      end
      if (rx_live && evt.frame) begin
        cnt_frames <= cnt_frames + COUNT_W'(1);
      end
      if (rx_live && evt.frame_crc_fail) begin
        cnt_crc_fail <= cnt_crc_fail + COUNT_W'(1);
      end
      if (rx_live && evt.frame_parity_fail) begin
        cnt_parity_fail <= cnt_parity_fail + COUNT_W'(1);
      end
      if (status_event) begin
        cnt_status <= cnt_status + COUNT_W'(1);
      end
      if (overrun_event) begin
        cnt_overrun <= cnt_overrun + COUNT_W'(evt.overrun_samples);
      end
    end
  end

  // In-flight counts per page
  for (genvar p = 0; p < MODCOD_PAGES; p++) begin : g_page
    logic up;
    logic down;

    assign up   = take && take_page == 1'(p);
    assign down = status_event && evt.status_page == 1'(p);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight[p] <= '0;
      end else if (!rx_live) begin
        inflight[p] <= INFLIGHT_W'(up);
      end else if (up && !down) begin
        inflight[p] <= inflight[p] + INFLIGHT_W'(1);
      end else if (down && !up && inflight[p] != '0) begin
        inflight[p] <= inflight[p] - INFLIGHT_W'(1);
      end
    end
  end

  // Dropped bursts, added over two clocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_sum <= '0;
      drop_add <= 1'b0;
      cnt_dropped <= '0;
    end else begin
      drop_add <= !rx_live;
      if (!rx_live) begin
        drop_sum <= {1'b0, inflight[0]} + {1'b0, inflight[1]};
      end
      if (drop_add) begin
        cnt_dropped <= cnt_dropped + COUNT_W'(drop_sum);
      end
    end
  end

endmodule
