rtl/fe/bdg_fe.sv
