[tasks]
b_taps
a_path
b_bmc
a_bmc
cover

[options]
b_taps: mode prove
a_path: mode prove
b_bmc: mode bmc
b_bmc: depth 45
a_bmc: mode bmc
a_bmc: depth 45
cover: mode cover
cover: depth 50

[engines]
b_taps: abc pdr
a_path: abc pdr
b_bmc: abc bmc3
a_bmc: abc bmc3
cover: smtbmc yices

[script]
b_taps: read_slang bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cmb_in_line.sv cmb_line_fv.sv --top cmb_line_fv
b_bmc: read_slang bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cmb_in_line.sv cmb_line_fv.sv --top cmb_line_fv
a_path: read_slang bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cmb_in_line.sv cmb_line_fv.sv --top cmb_line_fv -G A_PATH=1 -G TAPS=1
a_bmc: read_slang bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cmb_in_line.sv cmb_line_fv.sv --top cmb_line_fv -G A_PATH=1 -G TAPS=1
cover: read_slang bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cmb_in_line.sv cmb_line_fv.sv --top cmb_line_fv
prep -top cmb_line_fv

[files]
../../rtl/common/bdg_ram_sp_model.sv
../../rtl/common/bdg_ram_sp.sv
../../rtl/cmb/bdg_cmb_in_line.sv
cmb_line_fv.sv
