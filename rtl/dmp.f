rtl/dmp/bdg_dmp_pkg.sv
rtl/dmp/bdg_dmp_fpu.sv
rtl/dmp/bdg_dmp_hdr.sv
rtl/dmp/bdg_dmp_snr.sv
rtl/dmp/bdg_dmp.sv
