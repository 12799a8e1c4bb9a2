-f rtl/common.f
-f rtl/acq.f
dv/acq/bdg_acq_mag_tb.sv
