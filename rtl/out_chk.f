rtl/out/bdg_out_chk.sv
rtl/out/bdg_out_bind.sv
