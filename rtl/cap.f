rtl/cap/bdg_cap_writer.sv
rtl/cap/bdg_cap_reader.sv
rtl/cap/bdg_cap.sv
