-f rtl/common.f
-f rtl/ctl.f
-f rtl/fe.f
-f rtl/cmb.f
-f rtl/cap.f
-f rtl/acq.f
-f rtl/tim.f
-f rtl/pll.f
-f rtl/dmp.f
-f rtl/llr.f
-f rtl/ldp.f
-f rtl/out.f
-f rtl/dma.f
rtl/top/bdg_top.sv
