rtl/dma/rtm_dma_sva.sv
