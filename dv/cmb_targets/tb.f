-f rtl/common.f
-f rtl/fe.f
-f rtl/acq.f
-f rtl/cmb.f
-f rtl/fe_chk.f
-f rtl/acq_chk.f
-f rtl/cmb_chk.f
+incdir+dv/common
+incdir+dv/cmb_targets
dv/common/bdg_tb_axil_if.sv
dv/common/bdg_tb_axi_if.sv
dv/common/bdg_tb_iq_if.sv
dv/common/bdg_codes_pkg.sv
dv/common/bdg_tb_pkg.sv
dv/cmb_targets/cmb_targets_pkg.sv
dv/cmb_targets/tb_cmb_targets.sv
