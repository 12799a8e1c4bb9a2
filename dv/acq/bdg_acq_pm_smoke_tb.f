-f rtl/common.f
-f rtl/acq.f
-f rtl/acq_chk.f
+incdir+dv/common
+incdir+dv/acq
dv/acq/bdg_acq_tb_if.sv
dv/acq/bdg_acq_tb_pkg.sv
dv/acq/bdg_acq_pm_smoke_tb.sv
