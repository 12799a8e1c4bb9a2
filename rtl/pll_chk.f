rtl/pll/bdg_pll_chk.sv
rtl/pll/bdg_pll_bind.sv
