rtl/fe/bdg_fe_pkg.sv
rtl/fe/bdg_fe_sin_table.sv
rtl/fe/bdg_fe_product_sum.sv
rtl/fe/bdg_fe_mixer.sv
rtl/fe/bdg_fe_cic.sv
rtl/fe/bdg_fe_fir.sv
rtl/fe/bdg_fe_halfband.sv
rtl/fe/bdg_fe_agc.sv
rtl/fe/bdg_fe.sv
