[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 22
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 22

[engines]
bmc: abc bmc3
prove: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang bdg_pkg.sv bdg_rec_if.sv bdg_dma_ctl_if.sv bdg_ram_1r1w_free.sv bdg_dma_fifo.sv bdg_dma_issue.sv bdg_dma_wdata.sv bdg_dma_resp.sv bdg_dma.sv dma_env_fv.sv dma_tail_fv.sv --top dma_tail_fv
cover: read_slang bdg_pkg.sv bdg_rec_if.sv bdg_dma_ctl_if.sv bdg_ram_1r1w_free.sv bdg_dma_fifo.sv bdg_dma_issue.sv bdg_dma_wdata.sv bdg_dma_resp.sv bdg_dma.sv dma_env_fv.sv dma_tail_fv.sv --top dma_tail_fv
prove: read_slang -D INDUCTION_HELPERS bdg_pkg.sv bdg_rec_if.sv bdg_dma_ctl_if.sv bdg_ram_1r1w_free.sv bdg_dma_fifo.sv bdg_dma_issue.sv bdg_dma_wdata.sv bdg_dma_resp.sv bdg_dma.sv dma_env_fv.sv dma_tail_fv.sv --top dma_tail_fv
prep -top dma_tail_fv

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
dma_tail_fv.sv
