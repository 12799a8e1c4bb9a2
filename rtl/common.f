rtl/common/bdg_pkg.sv
rtl/common/bdg_win_if.sv
rtl/common/bdg_fe_ctl_if.sv
rtl/common/bdg_cmb_ctl_if.sv
rtl/common/bdg_cmb_rec_if.sv
rtl/common/bdg_cmb_loop_if.sv
rtl/common/bdg_desc_if.sv
rtl/common/bdg_link_if.sv
rtl/common/bdg_acq_if.sv
rtl/common/bdg_hdr_if.sv
rtl/common/bdg_done_if.sv
rtl/common/bdg_mem_if.sv
rtl/common/bdg_bank_if.sv
rtl/common/bdg_tok_if.sv
rtl/common/bdg_free_if.sv
rtl/common/bdg_rec_if.sv
rtl/common/bdg_cfg_if.sv
rtl/common/bdg_dma_ctl_if.sv
rtl/common/bdg_evt_if.sv
rtl/common/bdg_ram_sp_model.sv
rtl/common/bdg_ram_sp.sv
rtl/common/bdg_ram_1r1w_model.sv
rtl/common/bdg_ram_1r1w.sv
rtl/common/bdg_sync.sv
