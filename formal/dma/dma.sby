[tasks]
ready
read
read_legal
write
write_legal
route
drain
window
cover

[options]
ready: mode bmc
ready: depth 14
read: mode bmc
read: depth 20
read_legal: mode bmc
read_legal: depth 20
write: mode bmc
write: depth 20
write_legal: mode bmc
write_legal: depth 20
route: mode bmc
route: depth 20
drain: mode bmc
drain: depth 20
window: mode prove
window: depth 4
cover: mode cover
cover: depth 16

[engines]
ready: smtbmc boolector
read: smtbmc boolector
read_legal: smtbmc boolector
write: smtbmc boolector
write_legal: smtbmc boolector
route: smtbmc boolector
drain: smtbmc boolector
window: smtbmc yices
cover: smtbmc boolector

[script]
ready: read_slang -D RTM_FV_CHECK_READY --top rtm_dma_fv -f files.f
read: read_slang -D RTM_FV_CHECK_READ --top rtm_dma_fv -f files.f
read_legal: read_slang -D RTM_FV_CHECK_READ -D RTM_FV_NO_STRAY --top rtm_dma_fv -f files.f
write: read_slang -D RTM_FV_CHECK_WRITE --top rtm_dma_fv -f files.f
write_legal: read_slang -D RTM_FV_CHECK_WRITE -D RTM_FV_NO_STRAY --top rtm_dma_fv -f files.f
route: read_slang -D RTM_FV_CHECK_ROUTE --top rtm_dma_fv -f files.f
drain: read_slang -D RTM_FV_CHECK_DRAIN --top rtm_dma_fv -f files.f
window: read_slang -D RTM_FV_WINDOW -G SPAD_KIB=32 --top rtm_dma_fv -f files.f
cover: read_slang --top rtm_dma_fv -f files.f
prep -top rtm_dma_fv

[file files.f]
rtm_dma_skid.v
rtm_dma_rr_arb.v
rtm_dma_walker.v
rtm_dma_rd_chan.v
rtm_dma_wr_chan.v
rtm_dma_addr.v
rtm_dma_wdata.v
rtm_dma_resp.v
rtm_dma.v
rtm_fifo.v
rtm_ram_1r1w.v
rtm_dma_fv.sv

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
