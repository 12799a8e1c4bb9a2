# Row 45, the early flag of the magnitude stage driven to 0 instead of 1
# outside PM mode, on the stage and the detector together
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang gold.sv gate.sv bdg_acq_det.sv bdg_ram_1r1w_free.sv m045_side.sv m045_miter.sv --top bdg_acq_flag_miter
hierarchy -top bdg_acq_flag_miter
flatten
# Shared RAM read data, before prep turns the undriven reads into constants
connect -set u_gate.g_mag.u_mag.u_hold.rd_data u_gold.g_mag.u_mag.u_hold.rd_data
connect -set u_gate.u_det.u_buffer.rd_data u_gold.u_det.u_buffer.rd_data
setundef -anyseq
prep -top bdg_acq_flag_miter

[files]
gold.sv
gate.sv
../../rtl/acq/bdg_acq_det.sv
../common/bdg_ram_1r1w_free.sv
m045_side.sv
m045_miter.sv
