rtl/dmp/bdg_dmp_chk.sv
rtl/dmp/bdg_dmp_bind.sv
