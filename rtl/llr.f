rtl/llr/bdg_llr_banks.sv
rtl/llr/bdg_llr.sv
