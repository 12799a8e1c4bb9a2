rtl/cmb/bdg_cmb_be_chk.sv
rtl/cmb/bdg_cmb_be_bind.sv
