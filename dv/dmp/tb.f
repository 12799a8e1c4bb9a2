-f rtl/common.f
-f rtl/dmp.f
-f rtl/dmp_chk.f
dv/dmp/dmp_tb_pkg.sv
dv/dmp/tb_dmp.sv
dv/dmp/bdg_dmp_cover.sv
