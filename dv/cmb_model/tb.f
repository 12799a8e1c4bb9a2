+incdir+dv/common
rtl/common/bdg_pkg.sv
dv/common/bdg_tb_axil_if.sv
dv/common/bdg_tb_axi_if.sv
dv/common/bdg_tb_iq_if.sv
dv/common/bdg_codes_pkg.sv
dv/common/bdg_tb_pkg.sv
dv/cmb_model/tb_cmb_model.sv
