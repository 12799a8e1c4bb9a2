rtl/out/bdg_out.sv
