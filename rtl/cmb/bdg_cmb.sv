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
           bdg_win_if.dst                  win_a,
           bdg_win_if.dst                  win_b,
           bdg_win_if.src                  win,
           bdg_cmb_ctl_if.cmb              ctl,
           bdg_cmb_rec_if.src              rec
);

  bdg_cmb_loop_if loop ();

  bdg_cmb_in #(
      .LINE_SAMPLES(LINE_SAMPLES)
  ) u_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_rst_n          (rx_rst_n),
      .time_now          (time_now),
      .s_axis_iq_tvalid  (s_axis_iq_tvalid),
      .s_axis_iq_tready  (s_axis_iq_tready),
      .s_axis_iq_tdata   (s_axis_iq_tdata),
      .s_axis_iq_tuser   (s_axis_iq_tuser),
      .s_axis_iq_b_tvalid(s_axis_iq_b_tvalid),
      .s_axis_iq_b_tready(s_axis_iq_b_tready),
      .s_axis_iq_b_tdata (s_axis_iq_b_tdata),
      .s_axis_iq_b_tuser (s_axis_iq_b_tuser),
      .fe_valid          (fe_valid),
      .fe_a_data         (fe_a_data),
      .fe_b_data         (fe_b_data),
      .fe_ctl            (fe_ctl),
      .ctl               (ctl),
      .loop              (loop)
  );

  bdg_cmb_be u_be (
      .clk     (clk),
      .rx_rst_n(rx_rst_n),
      .fe_ctl  (fe_ctl),
      .win_a   (win_a),
      .win_b   (win_b),
      .win     (win),
      .ctl     (ctl),
      .rec     (rec),
      .loop    (loop)
  );

endmodule
