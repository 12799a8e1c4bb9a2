rtl/cmb/bdg_cmb_be_pkg.sv
rtl/cmb/bdg_cmb_be_tables_pkg.sv
rtl/cmb/bdg_cmb_be_cordic.sv
dv/cmb_be/tb_cmb_be_cordic.sv
