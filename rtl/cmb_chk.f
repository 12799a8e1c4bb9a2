-f rtl/cmb_in_chk.f
rtl/cmb/bdg_cmb_events_chk.sv
rtl/cmb/bdg_cmb_events_bind.sv
rtl/cmb/bdg_cmb_be_chk.sv
rtl/cmb/bdg_cmb_be_bind.sv
