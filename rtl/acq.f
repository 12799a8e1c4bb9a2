rtl/acq/bdg_acq.sv
