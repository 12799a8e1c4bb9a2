rtl/ldp/bdg_ldp_pkg.sv
rtl/ldp/bdg_ldp_rotate.sv
rtl/ldp/bdg_ldp_seq.sv
rtl/ldp/bdg_ldp_pass2.sv
rtl/ldp/bdg_ldp_core.sv
rtl/ldp/bdg_ldp.sv
