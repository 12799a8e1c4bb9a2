-f rtl/common.f
-f rtl/tim.f
-f rtl/pll.f
-f rtl/tim_chk.f
-f rtl/pll_chk.f
dv/loop/loop_pm_gen_pkg.sv
dv/loop/tb_loop_pm.sv
