// Cover points of the test plan seen at the acquisition unit's result port

covergroup bdg_acq_cg with function sample (
    int preamble, int segment, int fft_log2, bit detect, int hypothesis, int last_hypothesis
);
  preamble_length: coverpoint preamble {bins shortest = {256}; bins longest = {8192};}
  segment_length: coverpoint segment {bins shortest = {8}; bins longest = {64};}
  fft_size: coverpoint fft_log2 {
    bins n64 = {6}; bins n128 = {7}; bins n256 = {8}; bins n512 = {9}; bins n1024 = {10};
  }
  peak_first_hypothesis: coverpoint (detect && hypothesis == 0) {bins yes = {1};}
  peak_last_hypothesis: coverpoint (detect && hypothesis == last_hypothesis) {bins yes = {1};}
endgroup

module bdg_acq_cover
  import bdg_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      res_valid,
    input logic      res_ready,
    input bdg_desc_t res_desc
);

  bdg_acq_cg acq_cov = new();

  always_ff @(posedge clk)
    if (rst_n && res_valid && res_ready && !res_desc.skip)
      acq_cov.sample(int'(res_desc.prof.acq.preamble_len), int'(res_desc.prof.acq.seg_len),
                     int'(res_desc.prof.acq.fft_log2), res_desc.acq.detect,
                     int'(res_desc.acq.peak_hyp), 2 * int'(res_desc.prof.acq.win_sym) - 1);

endmodule

bind bdg_acq_tb bdg_acq_cover cover_ports (
    .clk      (tb.clk),
    .rst_n    (tb.rst_n),
    .res_valid(ring.res_valid),
    .res_ready(ring.res_ready),
    .res_desc (ring.res_desc)
);
