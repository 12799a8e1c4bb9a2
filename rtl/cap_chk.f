rtl/cap/bdg_cap_chk.sv
rtl/cap/bdg_cap_reader_chk.sv
rtl/cap/bdg_cap_bind.sv
rtl/cap/bdg_cap_fv_chk.sv
rtl/cap/bdg_cap_fv_bind.sv
