// Formal stand-in for the derandomizer. Its outputs are left undriven, so
// the solver picks the bits and the end of setup freely on every clock. That
// covers the real unit, which is busy for 32 clocks after setup, and the
// order and count proofs never look at the data.
module bdg_out_derand
  import bdg_pkg::*;
#(
    parameter int DERAND_W = 32
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                clk,
    input  logic                rst_n,
    input  logic                setup,
    input  logic [DERAND_W-1:0] poly,
    input  logic [DERAND_W-1:0] seed,
    output logic                busy,
    input  logic                restart,
    input  logic                step,
    output logic [   LANES-1:0] bits
    /* verilator lint_on UNUSEDSIGNAL */
);
endmodule
