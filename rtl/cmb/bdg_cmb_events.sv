// Window events to the front ends, delayed by the line's latency. The events
// travel down a shift register and the settings that come with a start wait
// in a two-entry queue for the delayed start, so the front ends see every
// event on the same antenna A sample as they would without the line.
module bdg_cmb_events
  import bdg_pkg::*;
(
    input logic             clk,
    input logic             rx_rst_n,
          bdg_fe_ctl_if.cmb ctl_in,
          bdg_fe_ctl_if.ctl ctl_out
);

  localparam int SLOTS = 2;

  typedef struct packed {
    logic                  start;
    logic                  open;
    logic [BURST_ID_W-1:0] open_id;
    logic                  close;
    logic                  close_cut;
  } event_t;

  typedef struct packed {
    bdg_fe_prof_t       prof;
    bdg_cmb_prof_t      cmb_prof;
    logic signed [31:0] doppler;
    logic signed [31:0] doppler_rate;
  } settings_t;

  event_t    events    [CMB_LATENCY];
  settings_t slots     [      SLOTS];
  logic      slot_head;
  logic      slot_tail;
  event_t    event_in;
  event_t    event_out;

  assign event_in = '{
          start: ctl_in.start,
          open: ctl_in.open,
          open_id: ctl_in.open_id,
          close: ctl_in.close,
          close_cut: ctl_in.close_cut
      };
  assign event_out = events[CMB_LATENCY-1];

  // Event delay line
  always_ff @(posedge clk) begin
    if (!rx_rst_n) begin
      for (int i = 0; i < CMB_LATENCY; i++) begin
        events[i] <= '0;
      end
    end else begin
      events[0] <= event_in;
      for (int i = 1; i < CMB_LATENCY; i++) begin
        events[i] <= events[i-1];
      end
    end
  end

  // Settings queue, written at each start and read at its delayed start
  always_ff @(posedge clk) begin
    if (!rx_rst_n) begin
      slot_head <= 1'b0;
      slot_tail <= 1'b0;
    end else begin
      if (event_in.start) begin
        slot_tail <= !slot_tail;
      end
      if (event_out.start) begin
        slot_head <= !slot_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_in.start) begin
      slots[slot_tail] <= '{
          prof: ctl_in.prof,
          cmb_prof: ctl_in.cmb_prof,
          doppler: ctl_in.doppler,
          doppler_rate: ctl_in.doppler_rate
      };
    end
  end

  assign ctl_out.start = event_out.start;
  assign ctl_out.open = event_out.open;
  assign ctl_out.open_id = event_out.open_id;
  assign ctl_out.close = event_out.close;
  assign ctl_out.close_cut = event_out.close_cut;
  assign ctl_out.prof = slots[slot_head].prof;
  assign ctl_out.cmb_prof = slots[slot_head].cmb_prof;
  assign ctl_out.doppler = slots[slot_head].doppler;
  assign ctl_out.doppler_rate = slots[slot_head].doppler_rate;

endmodule
