// Cover points of the test plan seen at the decoder's output tokens

covergroup bdg_ldp_cg with function sample (int iterations, int cap, bit parity_ok);
  iterations_one: coverpoint iterations {bins yes = {1};}
  iterations_at_cap: coverpoint (iterations == cap) {bins yes = {1};}
  early_termination: coverpoint (parity_ok && iterations < cap) {bins yes = {1};}
endgroup

module bdg_ldp_cover
  import bdg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                valid,
    input logic                ready,
    input bdg_tok_kind_e       kind,
    input bdg_cw_t             cw,
    input logic          [5:0] iter_cap
);

  bdg_ldp_cg ldp_cov = new();

  always_ff @(posedge clk)
    if (rst_n && valid && ready && kind == TOK_CW && !cw.truncated)
      ldp_cov.sample(int'(cw.iterations), int'(iter_cap), cw.parity_ok);

endmodule

bind bdg_ldp_tb bdg_ldp_cover cover_ports (
    .clk     (tb.clk),
    .rst_n   (tb.rst_n),
    .valid   (out_tok.valid),
    .ready   (out_tok.ready),
    .kind    (out_tok.kind),
    .cw      (out_tok.cw),
    .iter_cap(cfg.cfg.iter_cap)
);
