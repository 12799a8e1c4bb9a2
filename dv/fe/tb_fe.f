-f rtl/common.f
-f rtl/fe.f
-f rtl/fe_chk.f
dv/fe/bdg_fe_tb_pkg.sv
dv/fe/tb_fe.sv
dv/fe/bdg_fe_cover.sv
