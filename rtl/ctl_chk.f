rtl/ctl/bdg_ctl_chk.sv
rtl/ctl/bdg_ctl_bind.sv
