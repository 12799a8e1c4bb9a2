rtl/common/bdg_ram_sp_tiled.sv
rtl/common/bdg_ram_1r1w_tiled.sv
