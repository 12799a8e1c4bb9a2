rtl/pll/bdg_pll.sv
