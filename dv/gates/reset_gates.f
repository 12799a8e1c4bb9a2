rtl/common/bdg_pkg.sv
dv/gates/bdg_gates_ram_sp.sv
dv/gates/fakeram7_2048x39.sv
dv/gates/fakeram7_256x256.sv
dv/gates/fakeregfile_128x64.sv
dv/gates/bdg_top.sv
dv/gates/bdg_gates_reset_tb.sv
