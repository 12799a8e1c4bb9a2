[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 27
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang bdg_pkg.sv bdg_tok_if.sv bdg_bank_if.sv bdg_free_if.sv bdg_rec_if.sv bdg_cfg_if.sv bdg_evt_if.sv bdg_cmb_rec_if.sv bdg_ram_1r1w.sv bdg_ram_1r1w_model.sv bdg_out_derand_free.sv bdg_out_cmb.sv bdg_out.sv out_order_fv.sv --top out_order_fv
prep -top out_order_fv

[files]
../../rtl/common/bdg_pkg.sv
../../rtl/common/bdg_tok_if.sv
../../rtl/common/bdg_bank_if.sv
../../rtl/common/bdg_free_if.sv
../../rtl/common/bdg_rec_if.sv
../../rtl/common/bdg_cfg_if.sv
../../rtl/common/bdg_evt_if.sv
../../rtl/common/bdg_cmb_rec_if.sv
../../rtl/common/bdg_ram_1r1w.sv
../../rtl/common/bdg_ram_1r1w_model.sv
../common/bdg_out_derand_free.sv
../../rtl/out/bdg_out_cmb.sv
../../rtl/out/bdg_out.sv
out_order_fv.sv
