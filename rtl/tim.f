rtl/tim/bdg_tim.sv
