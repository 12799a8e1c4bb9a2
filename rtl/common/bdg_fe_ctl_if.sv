// Window events and Doppler settings from control to the front ends
interface bdg_fe_ctl_if;
  import bdg_pkg::*;

  logic                           start;
  bdg_fe_prof_t                   prof;
  bdg_cmb_prof_t                  cmb_prof;
  logic signed   [          31:0] doppler;
  logic signed   [          31:0] doppler_rate;
  logic                           open;
  logic          [BURST_ID_W-1:0] open_id;
  logic                           close;
  logic                           close_cut;

  modport ctl(output start, prof, cmb_prof, doppler, doppler_rate, open, open_id, close, close_cut);
  modport fe(input start, prof, doppler, doppler_rate, open, open_id, close, close_cut);
  modport cmb(input start, prof, cmb_prof, doppler, doppler_rate, open, open_id, close, close_cut);
endinterface
