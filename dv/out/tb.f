+incdir+dv/common
+incdir+dv/tests/cases
-f rtl/common.f
-f rtl/out.f
-f rtl/out_chk.f
dv/out/bdg_out_tb.sv
