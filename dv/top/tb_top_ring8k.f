+define+BDG_TB_RING_SAMPLES=8192
-f dv/top/tb_top.f
