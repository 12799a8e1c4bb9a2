-f rtl/common.f
-f rtl/fe.f
-f rtl/fe_chk.f
-f rtl/cmb.f
-f rtl/cmb_chk.f
+incdir+dv/common
+incdir+dv/cmb
dv/cmb/bdg_cmb_tb_pkg.sv
dv/cmb/bdg_cmb_tb.sv
dv/cmb/bdg_cmb_cover.sv
