rtl/acq/bdg_acq_chk.sv
rtl/acq/bdg_acq_bind.sv
