[tasks]
prove
cover
bmc
silent

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
bmc: mode bmc
bmc: depth 12
silent: mode bmc
silent: depth 66

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: abc bmc3
silent: abc bmc3

[script]
~silent: read_slang bdg_pkg.sv bdg_rec_if.sv bdg_dma_ctl_if.sv bdg_ram_1r1w_free.sv bdg_dma_fifo.sv bdg_dma_issue.sv bdg_dma_wdata.sv bdg_dma_resp.sv bdg_dma.sv dma_env_fv.sv dma_axi_fv.sv --top dma_axi_fv
silent: read_slang bdg_pkg.sv bdg_rec_if.sv bdg_dma_ctl_if.sv bdg_ram_1r1w_free.sv bdg_dma_fifo.sv bdg_dma_issue.sv bdg_dma_wdata.sv bdg_dma_resp.sv bdg_dma.sv dma_env_fv.sv dma_axi_fv.sv --top dma_axi_fv -G SILENT=1
prep -top dma_axi_fv

[files]
../../rtl/common/bdg_pkg.sv
../../rtl/common/bdg_rec_if.sv
../../rtl/common/bdg_dma_ctl_if.sv
../common/bdg_ram_1r1w_free.sv
../../rtl/dma/bdg_dma_fifo.sv
../../rtl/dma/bdg_dma_issue.sv
../../rtl/dma/bdg_dma_wdata.sv
../../rtl/dma/bdg_dma_resp.sv
../../rtl/dma/bdg_dma.sv
../common/dma_env_fv.sv
dma_axi_fv.sv
