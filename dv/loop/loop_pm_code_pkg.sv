// Codes, LDPC encoder and bit-exact decoder for the PM chain harness
package loop_pm_code_pkg;
  import bdg_pkg::*;

  `include "bdg_ldpc_model.sv"
  `include "bdg_ldpc_encoder.sv"
  `include "bdg_tb_util.svh"
  `include "bdg_tb_code.svh"
endpackage
