// Clock, reset and cycle count seen by the acquisition testbench classes
interface bdg_acq_tb_if;
  logic   clk;
  logic   rst_n;
  longint cycle;
endinterface
