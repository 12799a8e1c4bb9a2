// Loop corrections from the combiner's back end to its input side, and the
// input side's alignment state back
interface bdg_cmb_loop_if;
  import bdg_pkg::*;

  logic                          update;
  logic signed [  CMB_TAU_W-1:0] tau_step;
  logic signed [CMB_THETA_W-1:0] theta_step;
  logic signed [ CMB_RATE_W-1:0] freq_step;

  logic                          aligned;
  logic                          align_err;
  logic                          delay_err;
  logic signed [  CMB_TAU_W-1:0] tau;
  logic        [CMB_THETA_W-1:0] theta;
  logic signed [ CMB_RATE_W-1:0] freq_corr;

  modport be(
      output update, tau_step, theta_step, freq_step,
      input aligned, align_err, delay_err, tau, theta, freq_corr
  );
  modport in(
      input update, tau_step, theta_step, freq_step,
      output aligned, align_err, delay_err, tau, theta, freq_corr
  );
endinterface
