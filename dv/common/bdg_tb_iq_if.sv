// Testbench side of the sample input, the PPS input and the interrupt
interface bdg_tb_iq_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic        tuser;
  logic        pps;
  logic        irq;
  logic        rst_n;

  // Time counter value of the clock that ended at the last edge
  logic [63:0] time_now;

  // Receive path reset expected by the testbench, and samples taken in its first clock out
  logic        rx_rst_n_model;
  int          first_cycle_samples;
endinterface
