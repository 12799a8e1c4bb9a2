[tasks]
prove
cover
bmc

[options]
cover: mode cover
cover: depth 13
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 13

[engines]
cover: smtbmc yices
prove: smtbmc yices
bmc: abc bmc3

[script]
~prove: read_slang bdg_pkg.sv bdg_dma_fifo.sv bdg_dma_wdata.sv dma_wlast_fv.sv --top dma_wlast_fv
prove: read_slang -D INDUCTION_HELPERS bdg_pkg.sv bdg_dma_fifo.sv bdg_dma_wdata.sv dma_wlast_fv.sv --top dma_wlast_fv
prep -top dma_wlast_fv

[files]
../../rtl/common/bdg_pkg.sv
../../rtl/dma/bdg_dma_fifo.sv
../../rtl/dma/bdg_dma_wdata.sv
dma_wlast_fv.sv
