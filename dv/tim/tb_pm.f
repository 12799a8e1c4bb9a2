-f rtl/common.f
-f rtl/tim.f
-f rtl/tim_chk.f
dv/tim/tb_tim_pm.sv
