// Testbench classes shared by the top-level tests and the model programs
package bdg_tb_pkg;
  import bdg_pkg::*;

  `include "bdg_ldpc_model.sv"
  `include "bdg_ldpc_encoder.sv"
  `include "bdg_tb_util.svh"
  `include "bdg_tb_code.svh"
  `include "bdg_tb_burst.svh"
  `include "bdg_tb_drivers.svh"
  `include "bdg_tb_regs.svh"
  `include "bdg_tb_timing_loop.svh"
  `include "bdg_tb_rx_model.svh"
  `include "bdg_tb_pm_burst.svh"
  `include "bdg_tb_pm_model.svh"
  `include "bdg_tb_pm_cover.svh"
  `include "bdg_tb_cmb_channel.svh"
  `include "bdg_tb_cmb_model.svh"
  `include "bdg_tb_cover.svh"
  `include "bdg_tb_host.svh"
endpackage
