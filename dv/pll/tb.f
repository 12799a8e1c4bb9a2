-f rtl/common.f
-f rtl/pll.f
-f rtl/pll_chk.f
dv/pll/tb_pll.sv
