// Cover points of the test plan seen at the combiner's record and event ports

covergroup bdg_cmb_cg with function sample (
    int source, bit fallback, bit lock, bit unlock, bit align_err, bit delay_err
);
  source_used: coverpoint source {
    bins antenna_a = {0}; bins antenna_b = {1}; bins combination = {2};
  }
  fallback_to_a: coverpoint fallback {bins yes = {1};}
  locked: coverpoint lock {bins yes = {1};}
  unlocked: coverpoint unlock {bins yes = {1};}
  alignment_error: coverpoint align_err {bins yes = {1};}
  delay_clamp: coverpoint delay_err {bins yes = {1};}
endgroup

module bdg_cmb_cover
  import bdg_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         rec_valid,
    input bdg_cmb_rec_t rec,
    input bdg_cmb_evt_t evt
);

  bdg_cmb_cg cmb_cov = new();

  always_ff @(posedge clk) begin
    if (rst_n && (rec_valid || evt != '0))
      cmb_cov.sample(rec_valid ? int'(rec.source) : -1, evt.fallback || (rec_valid && rec.fallback),
                     evt.lock, evt.unlock, evt.align_err, evt.delay_err);
  end

endmodule

bind bdg_cmb_tb bdg_cmb_cover cover_ports (
    .clk      (clk),
    .rst_n    (rst_n),
    .rec_valid(rec.valid),
    .rec      (rec.rec),
    .evt      (cmb_ctl.evt)
);
