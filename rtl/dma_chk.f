rtl/dma/bdg_dma_chk.sv
rtl/dma/bdg_dma_bind.sv
rtl/dma/bdg_dma_fv_chk.sv
rtl/dma/bdg_dma_fv_bind.sv
