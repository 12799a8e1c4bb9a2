module bdg_acq
  import bdg_pkg::*;
#(
    parameter int MAX_FFT = 1024
) (
    input logic    clk,
    input logic    rst_n,
    bdg_acq_if.acq ring,
    bdg_cfg_if.unit cfg,
    bdg_evt_if.acq evt
);
  // Placeholder until the unit lands
  assign ring.job_ready = 1'b0;
  assign ring.req_valid = 1'b0;
  assign ring.req_start = '0;
  assign ring.req_count = '0;
  assign ring.rd_ready = 1'b0;
  assign ring.res_valid = 1'b0;
  assign ring.res_desc = '0;
  assign evt.detected = 1'b0;
endmodule
