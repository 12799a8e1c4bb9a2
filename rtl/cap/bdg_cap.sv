module bdg_cap
  import bdg_pkg::*;
#(
    parameter int RING_SAMPLES = 131072
) (
    input logic     clk,
    input logic     rst_n,
    bdg_win_if.dst  win,
    bdg_desc_if.dst win_desc,
    bdg_acq_if.cap  acq,
    bdg_link_if.src replay,
    bdg_done_if.cap done,
    bdg_evt_if.cap  evt
);
  // Placeholder until the unit lands
  assign win_desc.ready = 1'b0;
  assign acq.job_valid = 1'b0;
  assign acq.job_desc = '0;
  assign acq.req_ready = 1'b0;
  assign acq.rd_valid = 1'b0;
  assign acq.rd_sample = '0;
  assign acq.rd_last = 1'b0;
  assign acq.res_ready = 1'b0;
  assign replay.valid = 1'b0;
  assign replay.data = '0;
  assign replay.burst_id = '0;
  assign replay.desc_valid = 1'b0;
  assign replay.desc = '0;
  assign done.ready = 1'b0;
  assign evt.overrun = 1'b0;
  assign evt.overrun_samples = '0;
endmodule
