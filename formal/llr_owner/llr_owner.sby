[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang bdg_pkg.sv bdg_link_if.sv bdg_tok_if.sv bdg_bank_if.sv bdg_free_if.sv bdg_ram_1r1w_free.sv bdg_llr_banks.sv bdg_llr.sv llr_owner_fv.sv --top llr_owner_fv
prep -top llr_owner_fv

[files]
../../rtl/common/bdg_pkg.sv
../../rtl/common/bdg_link_if.sv
../../rtl/common/bdg_tok_if.sv
../../rtl/common/bdg_bank_if.sv
../../rtl/common/bdg_free_if.sv
../common/bdg_ram_1r1w_free.sv
../../rtl/llr/bdg_llr_banks.sv
../../rtl/llr/bdg_llr.sv
llr_owner_fv.sv
