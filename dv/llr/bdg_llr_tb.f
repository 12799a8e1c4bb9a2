-f rtl/common.f
-f rtl/llr.f
-f rtl/llr_chk.f
dv/common/bdg_codes_pkg.sv
dv/llr/bdg_llr_tb_pkg.sv
dv/llr/bdg_llr_tb.sv
