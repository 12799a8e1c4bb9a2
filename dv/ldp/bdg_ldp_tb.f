-f rtl/common.f
-f rtl/ldp.f
-f rtl/ldp_chk.f
dv/common/bdg_codes_pkg.sv
+incdir+dv/common
+incdir+dv/ldp
dv/ldp/bdg_ldp_tb_if.sv
dv/ldp/bdg_ldp_tb_pkg.sv
dv/ldp/bdg_ldp_tb.sv
dv/ldp/bdg_ldp_cover.sv
