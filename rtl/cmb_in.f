rtl/cmb/bdg_cmb_in_line.sv
rtl/cmb/bdg_cmb_in_align.sv
rtl/cmb/bdg_cmb_in_model.sv
rtl/cmb/bdg_cmb_in_farrow.sv
rtl/cmb/bdg_cmb_in_rotator.sv
rtl/cmb/bdg_cmb_in.sv
