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
limit bit burst
limit_prove burst
walk_rd bit burst
walk_wr bit burst
walk_wr_long bit burst
ids bit burst
limit_cover burst
walk_cover burst
walk_wr_cover burst
walk_wr_long_cover burst
ids_cover burst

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
limit: mode bmc
limit: depth 24
limit_prove: mode prove
limit_prove: depth 2
ids: mode prove
walk_rd: mode bmc
walk_rd: depth 16
walk_wr: mode bmc
walk_wr: depth 14
walk_wr_long: mode bmc
walk_wr_long: depth 21
limit_cover: mode cover
limit_cover: depth 24
walk_cover: mode cover
walk_cover: depth 16
walk_wr_cover: mode cover
walk_wr_cover: depth 14
walk_wr_long_cover: mode cover
walk_wr_long_cover: depth 21
ids_cover: mode cover
ids_cover: depth 10
bit: vcd_sim on

[engines]
ready: abc bmc3
read: abc scorr; bmc3
read_legal: abc scorr; bmc3
write: abc scorr; bmc3
write_legal: abc bmc3
route: abc scorr; bmc3
drain: abc bmc3
window: smtbmc bitwuzla
cover: smtbmc boolector
limit: abc scorr; bmc3
limit_prove: smtbmc yices
ids: abc pdr
walk_rd: abc scorr; bmc3
walk_wr: abc bmc3
walk_wr_long: abc scorr; bmc3
limit_cover: smtbmc boolector
walk_cover: smtbmc boolector
walk_wr_cover: smtbmc boolector
walk_wr_long_cover: smtbmc boolector
ids_cover: smtbmc yices

[script]
ready: read_slang -D RTM_FV_CHECK_READY -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
read: read_slang -D RTM_FV_CHECK_READ -G WR_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
read_legal: read_slang -D RTM_FV_CHECK_READ -D RTM_FV_NO_STRAY -G WR_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
write: read_slang -D RTM_FV_CHECK_WRITE -G RD_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
write_legal: read_slang -D RTM_FV_CHECK_WRITE -D RTM_FV_NO_STRAY -G RD_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
route: read_slang -D RTM_FV_CHECK_ROUTE -G WR_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
drain: read_slang -D RTM_FV_CHECK_DRAIN -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
window: read_slang -D RTM_FV_WINDOW -G SPAD_KIB=32 -G MAX_ROW_BYTES=128 --top rtm_dma_fv -f files.f
cover: read_slang -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
limit: read_slang -D RTM_FV_LIMIT -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
limit_prove: read_slang -D RTM_FV_LIMIT -G RD_FIFO_DEPTH=64 -G LIMIT_MASK=63 -G MAX_ROW_BYTES=512 --top rtm_dma_burst_fv -f files.f
walk_rd: read_slang -D RTM_FV_WALK -G RD_FIFO_DEPTH=64 -G WALK_CHANNEL=5 -G MIN_ROW_BYTES=480 -G MAX_ROW_BYTES=544 --top rtm_dma_burst_fv -f files.f
walk_wr: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=9 -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
walk_wr_long: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=9 -G MIN_ROW_BYTES=480 -G MAX_ROW_BYTES=512 -G MAX_ROWS=1 --top rtm_dma_burst_fv -f files.f
ids: read_slang -D RTM_FV_IDS -G MAX_ROW_BYTES=64 -G MAX_ROWS=2 --top rtm_dma_burst_fv -f files.f
limit_cover: read_slang -D RTM_FV_LIMIT -G LIMIT_REACH=1 -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
walk_cover: read_slang -D RTM_FV_WALK -G RD_FIFO_DEPTH=64 -G WALK_CHANNEL=5 -G MIN_ROW_BYTES=480 -G MAX_ROW_BYTES=544 --top rtm_dma_burst_fv -f files.f
walk_wr_cover: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=9 -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
walk_wr_long_cover: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=9 -G MIN_ROW_BYTES=480 -G MAX_ROW_BYTES=512 -G MAX_ROWS=1 --top rtm_dma_burst_fv -f files.f
ids_cover: read_slang -D RTM_FV_IDS -G MAX_ROW_BYTES=64 -G MAX_ROWS=2 --top rtm_dma_burst_fv -f files.f
~burst: prep -top rtm_dma_fv
burst: prep -top rtm_dma_burst_fv
bit: memory_map -formal
bit: techmap
bit: setundef -anyseq

[file files.f]
rtm_dma_skid.v
rtm_dma_slice.v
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
rtm_dma_burst_fv.sv

[files]
rtl/rtm_defs.vh
rtl/rtm_widths.vh
rtl/common/rtm_fifo.v
rtl/common/rtm_ram_1r1w.v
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
formal/dma/rtm_dma_fv.sv
formal/dma/rtm_dma_burst_fv.sv
