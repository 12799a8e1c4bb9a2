rtl/cmb/bdg_cmb_in_chk.sv
rtl/cmb/bdg_cmb_in_bind.sv
