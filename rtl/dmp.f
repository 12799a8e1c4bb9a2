rtl/dmp/bdg_dmp.sv
