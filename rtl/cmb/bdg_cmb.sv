// Two-antenna combiner: the input side delays and turns antenna B into line
// with antenna A ahead of the two front ends, and the back end correlates the
// two front-end outputs, closes the delay and fringe loops through the input
// side and chooses or combines the samples that go on to the capture ring.
module bdg_cmb
  import bdg_pkg::*;
#(
    parameter int LINE_SAMPLES = 16384
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rx_rst_n,
    input  logic              [TIME_W-1:0] time_now,
    input  logic                           s_axis_iq_tvalid,
    output logic                           s_axis_iq_tready,
    input  logic              [      31:0] s_axis_iq_tdata,
    input  logic                           s_axis_iq_tuser,
    input  logic                           s_axis_iq_b_tvalid,
    output logic                           s_axis_iq_b_tready,
    input  logic              [      31:0] s_axis_iq_b_tdata,
    input  logic                           s_axis_iq_b_tuser,
    output logic                           fe_valid,
    output logic              [      31:0] fe_a_data,
    output logic              [      31:0] fe_b_data,
           bdg_fe_ctl_if.cmb               fe_ctl,
           bdg_fe_ctl_if.ctl               fe_ctl_fe,
           bdg_win_if.dst                  win_a,
           bdg_win_if.dst                  win_b,
           bdg_win_if.src                  win,
           bdg_cmb_ctl_if.cmb              ctl,
           bdg_cmb_rec_if.src              rec
);

  bdg_cmb_loop_if loop ();
  bdg_fe_ctl_if fe_events ();

  // Window events as the front ends see them, CMB_LATENCY clocks after
  // control's, so the line's latency costs control nothing
  bdg_cmb_events u_events (
      .clk     (clk),
      .rx_rst_n(rx_rst_n),
      .ctl_in  (fe_ctl),
      .ctl_out (fe_events)
  );

  assign fe_ctl_fe.start = fe_events.start;
  assign fe_ctl_fe.prof = fe_events.prof;
  assign fe_ctl_fe.cmb_prof = fe_events.cmb_prof;
  assign fe_ctl_fe.doppler = fe_events.doppler;
  assign fe_ctl_fe.doppler_rate = fe_events.doppler_rate;
  assign fe_ctl_fe.open = fe_events.open;
  assign fe_ctl_fe.open_id = fe_events.open_id;
  assign fe_ctl_fe.close = fe_events.close;
  assign fe_ctl_fe.close_cut = fe_events.close_cut;

  bdg_cmb_in #(
      .LINE_SAMPLES(LINE_SAMPLES)
  ) u_in (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_rst_n    (rx_rst_n),
      .time_now    (time_now),
      .a_valid     (s_axis_iq_tvalid),
      .a_ready     (s_axis_iq_tready),
      .a_data      (s_axis_iq_tdata),
      .a_mark      (s_axis_iq_tuser),
      .b_valid     (s_axis_iq_b_tvalid),
      .b_ready     (s_axis_iq_b_tready),
      .b_data      (s_axis_iq_b_tdata),
      .b_mark      (s_axis_iq_b_tuser),
      .fe_valid    (fe_valid),
      .fe_a_data   (fe_a_data),
      .fe_b_data   (fe_b_data),
      .window_open (fe_events.open),
      .window_close(fe_events.close),
      .window_cut  (fe_events.close_cut),
      .enable      (ctl.cfg.enable),
      .d_ref       (ctl.cfg.d_ref),
      .model       (ctl.model),
      .model_load  (ctl.model_load),
      .loop        (loop)
  );

  bdg_cmb_be u_be (
      .clk     (clk),
      .rx_rst_n(rx_rst_n),
      .fe_ctl  (fe_events),
      .win_a   (win_a),
      .win_b   (win_b),
      .win     (win),
      .ctl     (ctl),
      .rec     (rec),
      .loop    (loop)
  );

endmodule
