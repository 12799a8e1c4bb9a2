rtl/tim/bdg_tim_farrow.sv
rtl/tim/bdg_tim_pattern.sv
rtl/tim/bdg_tim.sv
