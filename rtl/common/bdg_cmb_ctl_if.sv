// Combiner settings, model load and state between control and the combiner
interface bdg_cmb_ctl_if;
  import bdg_pkg::*;

  bdg_cmb_cfg_t    cfg;
  bdg_cmb_model_t  model;
  logic            model_load;
  bdg_cmb_status_t status;
  bdg_cmb_evt_t    evt;

  modport ctl(output cfg, model, model_load, input status, evt);
  modport cmb(input cfg, model, model_load, output status, evt);
endinterface
