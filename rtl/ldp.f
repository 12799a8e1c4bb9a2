rtl/ldp/bdg_ldp.sv
