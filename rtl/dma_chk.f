rtl/dma/bdg_dma_chk.sv
rtl/dma/bdg_dma_bind.sv
