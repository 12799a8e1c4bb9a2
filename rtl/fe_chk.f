rtl/fe/bdg_fe_chk.sv
rtl/fe/bdg_fe_bind.sv
