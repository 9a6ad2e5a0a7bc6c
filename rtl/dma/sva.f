rtl/dma/rtm_dma_sva.sv
rtl/dma/rtm_dma_slice_sva.sv
