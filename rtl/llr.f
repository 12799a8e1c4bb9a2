rtl/llr/bdg_llr.sv
