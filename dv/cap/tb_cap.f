-f rtl/common.f
-f rtl/cap.f
-f rtl/cap_chk.f
dv/cap/bdg_cap_tb_pkg.sv
dv/cap/tb_cap.sv
