rtl/llr/bdg_llr_chk.sv
rtl/llr/bdg_llr_bind.sv
rtl/llr/bdg_llr_fv_chk.sv
rtl/llr/bdg_llr_fv_bind.sv
