// Classes of the decoder testbench
package bdg_ldp_tb_pkg;
  import bdg_pkg::*;

  `include "bdg_tb_util.svh"
  `include "bdg_ldpc_model.sv"
  `include "bdg_ldpc_encoder.sv"
  `include "bdg_ldp_code.sv"
  `include "bdg_ldp_env.sv"
endpackage
