rtl/cap/bdg_cap.sv
