dv/pll/bdg_pll_trace.sv
dv/pll/bdg_pll_trace_bind.sv
