-f rtl/cmb_in.f
rtl/cmb/bdg_cmb_events.sv
rtl/cmb/bdg_cmb_be_pkg.sv
rtl/cmb/bdg_cmb_be_tables_pkg.sv
rtl/cmb/bdg_cmb_be_cordic.sv
rtl/cmb/bdg_cmb_be_div.sv
rtl/cmb/bdg_cmb_be_mul.sv
rtl/cmb/bdg_cmb_be_wmul.sv
rtl/cmb/bdg_cmb_be_norm.sv
rtl/cmb/bdg_cmb_be_corr.sv
rtl/cmb/bdg_cmb_be_sub.sv
rtl/cmb/bdg_cmb_be_block.sv
rtl/cmb/bdg_cmb_be.sv
rtl/cmb/bdg_cmb.sv
