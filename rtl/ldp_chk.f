rtl/ldp/bdg_ldp_chk.sv
rtl/ldp/bdg_ldp_bind.sv
