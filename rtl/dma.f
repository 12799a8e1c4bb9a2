rtl/dma/bdg_dma_fifo.sv
rtl/dma/bdg_dma_issue.sv
rtl/dma/bdg_dma_wdata.sv
rtl/dma/bdg_dma_resp.sv
rtl/dma/bdg_dma.sv
