rtl/fe/bdg_fe_pkg.sv
rtl/fe/bdg_fe_sin_table.sv
