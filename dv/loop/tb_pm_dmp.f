-f rtl/common.f
-f rtl/tim.f
-f rtl/pll.f
-f rtl/dmp.f
-f rtl/tim_chk.f
-f rtl/pll_chk.f
-f rtl/dmp_chk.f
+incdir+dv/common
dv/common/bdg_codes_pkg.sv
dv/loop/loop_pm_gen_pkg.sv
dv/loop/loop_pm_code_pkg.sv
dv/loop/tb_loop_pm_dmp.sv
