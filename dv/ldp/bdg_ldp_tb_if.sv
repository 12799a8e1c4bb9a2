// Clock, reset and cycle count seen by the decoder testbench classes
interface bdg_ldp_tb_if;
  logic   clk;
  logic   rst_n;
  longint cycle;
endinterface
