rtl/out/bdg_out_derand.sv
rtl/out/bdg_out_cmb.sv
rtl/out/bdg_out.sv
