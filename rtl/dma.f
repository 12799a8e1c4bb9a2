rtl/dma/bdg_dma.sv
