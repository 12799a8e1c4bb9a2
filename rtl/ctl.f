rtl/ctl/bdg_ctl_pkg.sv
rtl/ctl/bdg_ctl_axil.sv
rtl/ctl/bdg_ctl_regs.sv
rtl/ctl/bdg_ctl_tables.sv
rtl/ctl/bdg_ctl_modcod.sv
rtl/ctl/bdg_ctl_code.sv
rtl/ctl/bdg_ctl_time.sv
rtl/ctl/bdg_ctl_cmp.sv
rtl/ctl/bdg_ctl_seq.sv
rtl/ctl/bdg_ctl_count.sv
rtl/ctl/bdg_ctl_cmb.sv
rtl/ctl/bdg_ctl_irq.sv
rtl/ctl/bdg_ctl.sv
