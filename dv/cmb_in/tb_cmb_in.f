-f rtl/common.f
rtl/fe/bdg_fe_sin_table.sv
-f rtl/cmb_in.f
-f rtl/cmb_in_chk.f
dv/cmb_in/tb_cmb_in.sv
