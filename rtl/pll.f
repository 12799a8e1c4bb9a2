rtl/pll/bdg_pll_sine.sv
rtl/pll/bdg_pll_derot.sv
rtl/pll/bdg_pll.sv
