[tasks]
b_taps
a_path
cover

[options]
b_taps: mode prove
a_path: mode prove
cover: mode cover
cover: depth 30

[engines]
b_taps: abc pdr
a_path: abc pdr
cover: smtbmc yices

[script]
b_taps: read_slang bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cmb_in_line.sv cmb_line_fv.sv --top cmb_line_fv -G WRAP=0
a_path: read_slang bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cmb_in_line.sv cmb_line_fv.sv --top cmb_line_fv -G A_PATH=1 -G TAPS=1
cover: read_slang bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cmb_in_line.sv cmb_line_fv.sv --top cmb_line_fv
prep -top cmb_line_fv

[files]
../../rtl/common/bdg_ram_sp_model.sv
../../rtl/common/bdg_ram_sp.sv
../../rtl/cmb/bdg_cmb_in_line.sv
cmb_line_fv.sv
