rtl/cap/bdg_cap_chk.sv
rtl/cap/bdg_cap_reader_chk.sv
rtl/cap/bdg_cap_bind.sv
