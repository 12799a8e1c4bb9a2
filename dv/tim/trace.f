dv/tim/bdg_tim_trace.sv
dv/tim/bdg_tim_farrow_trace.sv
dv/tim/bdg_tim_trace_bind.sv
