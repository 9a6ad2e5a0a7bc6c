rtl/dma/rtm_dma_skid.v
rtl/dma/rtm_dma_slice.v
rtl/dma/rtm_dma_rr_arb.v
rtl/dma/rtm_dma_walker.v
rtl/dma/rtm_dma_rd_chan.v
rtl/dma/rtm_dma_wr_chan.v
rtl/dma/rtm_dma_addr.v
rtl/dma/rtm_dma_wdata.v
rtl/dma/rtm_dma_resp.v
rtl/dma/rtm_dma.v
