rtl/tim/bdg_tim_chk.sv
rtl/tim/bdg_tim_pattern_chk.sv
rtl/tim/bdg_tim_bind.sv
