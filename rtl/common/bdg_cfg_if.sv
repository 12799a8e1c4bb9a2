// Global settings from the register file
interface bdg_cfg_if;
  import bdg_pkg::*;

  bdg_cfg_t cfg;

  modport ctl(output cfg);
  modport unit(input cfg);
endinterface
