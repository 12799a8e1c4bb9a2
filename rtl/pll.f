rtl/pll/bdg_pll_pkg.sv
rtl/pll/bdg_pll_sine.sv
rtl/pll/bdg_pll_derot.sv
rtl/pll/bdg_pll_layout.sv
rtl/pll/bdg_pll_detector.sv
rtl/pll/bdg_pll_nco.sv
rtl/pll/bdg_pll_corr.sv
rtl/pll/bdg_pll_lock.sv
rtl/pll/bdg_pll_arms.sv
rtl/pll/bdg_pll_group.sv
rtl/pll/bdg_pll.sv
