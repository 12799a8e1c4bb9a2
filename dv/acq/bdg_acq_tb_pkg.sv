// Classes of the acquisition testbench
package bdg_acq_tb_pkg;
  import bdg_pkg::*;

  `include "bdg_tb_util.svh"
  `include "bdg_acq_model.sv"
  `include "bdg_acq_gen.sv"
  `include "bdg_acq_grouping.sv"
  `include "bdg_acq_pm_check.sv"
  `include "bdg_acq_env.sv"
endpackage
