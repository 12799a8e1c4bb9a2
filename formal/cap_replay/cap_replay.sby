[tasks]
bmc
reads
cover
prove

[options]
bmc: mode bmc
bmc: depth 18
reads: mode bmc
reads: depth 16
cover: mode cover
cover: depth 20
prove: mode prove

[engines]
bmc: abc bmc3
reads: abc bmc3
cover: smtbmc yices
prove: abc pdr

[script]
~bmc: read_slang bdg_pkg.sv bdg_win_if.sv bdg_desc_if.sv bdg_link_if.sv bdg_acq_if.sv bdg_done_if.sv bdg_evt_if.sv bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cap_writer.sv bdg_cap_reader.sv bdg_cap.sv cap_replay_fv.sv --top cap_replay_fv
bmc: read_slang bdg_pkg.sv bdg_win_if.sv bdg_desc_if.sv bdg_link_if.sv bdg_acq_if.sv bdg_done_if.sv bdg_evt_if.sv bdg_ram_sp_model.sv bdg_ram_sp.sv bdg_cap_writer.sv bdg_cap_reader.sv bdg_cap.sv cap_replay_fv.sv --top cap_replay_fv -G WATCH=0
prep -top cap_replay_fv

[files]
../../rtl/common/bdg_pkg.sv
../../rtl/common/bdg_win_if.sv
../../rtl/common/bdg_desc_if.sv
../../rtl/common/bdg_link_if.sv
../../rtl/common/bdg_acq_if.sv
../../rtl/common/bdg_done_if.sv
../../rtl/common/bdg_evt_if.sv
../../rtl/common/bdg_ram_sp_model.sv
../../rtl/common/bdg_ram_sp.sv
../../rtl/cap/bdg_cap_writer.sv
../../rtl/cap/bdg_cap_reader.sv
../../rtl/cap/bdg_cap.sv
cap_replay_fv.sv
