rtl/out/bdg_out_chk.sv
rtl/out/bdg_out_bind.sv
rtl/out/bdg_out_fv_chk.sv
rtl/out/bdg_out_fv_bind.sv
