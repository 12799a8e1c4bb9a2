// Top-level test environment and tests
package bdg_top_pkg;
  import bdg_pkg::*;
  import bdg_tb_pkg::*;

  `include "bdg_top_cmb_port.svh"
  `include "bdg_top_env.svh"
endpackage
