+define+BDG_CTL_TB_LATENCY=8
-f dv/ctl/tb.f
