rtl/llr/bdg_llr_chk.sv
rtl/llr/bdg_llr_bind.sv
