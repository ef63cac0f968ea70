rtl/dma/gsk_dma_rd.sv
rtl/dma/gsk_dma_wr.sv
rtl/dma/gsk_dma.sv
