[tasks]
ready
read
read_legal
write
write_legal
stray
cover

[options]
ready: mode bmc
ready: depth 14
read: mode bmc
read: depth 14
read_legal: mode bmc
read_legal: depth 14
write: mode bmc
write: depth 14
write_legal: mode bmc
write_legal: depth 14
stray: mode bmc
stray: depth 14
cover: mode cover
# A beat reaches a read stream only after its AR handshake, c_delivered at step 10
cover: depth 12

[engines]
ready: smtbmc boolector
read: smtbmc boolector
read_legal: smtbmc boolector
write: smtbmc boolector
write_legal: smtbmc boolector
stray: smtbmc boolector
cover: smtbmc boolector

[script]
read -formal rtm_dma_skid.v rtm_dma_rr_arb.v rtm_dma_walker.v
read -formal rtm_dma_rd_chan.v rtm_dma_wr_chan.v rtm_dma_addr.v
read -formal rtm_dma_wdata.v rtm_dma_resp.v rtm_dma.v
read -formal rtm_fifo.v rtm_ram_1r1w.v
ready: read -formal -DRTM_FV_CHECK_READY rtm_dma_fv.sv
read: read -formal -DRTM_FV_CHECK_READ rtm_dma_fv.sv
read_legal: read -formal -DRTM_FV_CHECK_READ -DRTM_FV_NO_STRAY rtm_dma_fv.sv
write: read -formal -DRTM_FV_CHECK_WRITE rtm_dma_fv.sv
write_legal: read -formal -DRTM_FV_CHECK_WRITE -DRTM_FV_NO_STRAY rtm_dma_fv.sv
stray: read -formal -DRTM_FV_CHECK_STRAY rtm_dma_fv.sv
cover: read -formal rtm_dma_fv.sv
prep -top rtm_dma_fv

[files]
rtl/rtm_defs.vh
rtl/common/rtm_fifo.v
rtl/common/rtm_ram_1r1w.v
rtl/dma/rtm_dma_skid.v
rtl/dma/rtm_dma_rr_arb.v
rtl/dma/rtm_dma_walker.v
rtl/dma/rtm_dma_rd_chan.v
rtl/dma/rtm_dma_wr_chan.v
rtl/dma/rtm_dma_addr.v
rtl/dma/rtm_dma_wdata.v
rtl/dma/rtm_dma_resp.v
rtl/dma/rtm_dma.v
formal/dma/rtm_dma_fv.sv
