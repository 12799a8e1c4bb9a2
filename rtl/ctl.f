rtl/ctl/bdg_ctl.sv
