[tasks]
ready bit
read bit
read_legal bit
write bit
write_legal bit
route bit
drain bit
window
cover

[options]
ready: mode bmc
ready: depth 20
read: mode bmc
read: depth 20
read_legal: mode bmc
read_legal: depth 20
write: mode bmc
write: depth 20
write_legal: mode bmc
write_legal: depth 20
route: mode bmc
route: depth 16
drain: mode bmc
drain: depth 16
window: mode prove
window: depth 4
cover: mode cover
cover: depth 16

[engines]
ready: abc bmc3
read: abc bmc3
read_legal: abc bmc3
write: abc bmc3
write_legal: abc bmc3
route: abc bmc3
drain: abc bmc3
window: smtbmc yices
cover: smtbmc boolector

[script]
ready: read_slang -D RTM_FV_CHECK_READY -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
read: read_slang -D RTM_FV_CHECK_READ -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
read_legal: read_slang -D RTM_FV_CHECK_READ -D RTM_FV_NO_STRAY -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
write: read_slang -D RTM_FV_CHECK_WRITE -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
write_legal: read_slang -D RTM_FV_CHECK_WRITE -D RTM_FV_NO_STRAY -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
route: read_slang -D RTM_FV_CHECK_ROUTE -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
drain: read_slang -D RTM_FV_CHECK_DRAIN -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
window: read_slang -D RTM_FV_WINDOW -G SPAD_KIB=32 -G MAX_ROW_BYTES=128 --top rtm_dma_fv -f files.f
cover: read_slang -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
prep -top rtm_dma_fv
bit: memory_map -formal
bit: techmap
bit: setundef -anyseq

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
