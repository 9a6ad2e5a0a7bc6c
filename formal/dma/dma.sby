[tasks]
ready bit
read bit
read_legal bit
write bit
write_legal bit
write_wr4 bit
route bit
drain bit
window
window_wr4
cover
limit bit burst
limit_prove burst
walk_rd bit burst
walk_wr bit burst
walk_wr4 bit burst
walk_wr_long bit burst
ids bit burst
limit_cover burst
walk_cover burst
walk_wr_cover burst
walk_wr4_cover burst
walk_wr_long_cover burst
ids_cover burst
copy_spill bit copy_check keep_order
copy_restore bit copy_check keep_order
copy_hidden bit copy_check keep_hidden
copy_axi bit copy_check keep_axi
copy_drain bit copy_check keep_drain
copy_cover bit
copy_switch_cover bit
limit_context bit burst
limit_context_cover burst
bug_copy_order bit copy_check keep_order dma_bug
bug_copy_hidden bit copy_check keep_hidden dma_bug
bug_copy_axi bit copy_check keep_axi dma_bug
bug_copy_drain bit copy_check keep_drain wr_bug
bug_limit_context bit burst keep_port dma_bug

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
write_wr4: mode bmc
write_wr4: depth 20
route: mode bmc
route: depth 16
drain: mode bmc
drain: depth 16
window: mode prove
window: depth 4
window_wr4: mode prove
window_wr4: depth 4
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
walk_wr4: mode bmc
walk_wr4: depth 14
walk_wr_long: mode bmc
walk_wr_long: depth 21
limit_cover: mode cover
limit_cover: depth 24
walk_cover: mode cover
walk_cover: depth 16
walk_wr_cover: mode cover
walk_wr_cover: depth 14
walk_wr4_cover: mode cover
walk_wr4_cover: depth 14
walk_wr_long_cover: mode cover
walk_wr_long_cover: depth 21
ids_cover: mode cover
ids_cover: depth 10
copy_spill: mode bmc
copy_spill: depth 20
copy_restore: mode bmc
copy_restore: depth 18
copy_hidden: mode bmc
copy_hidden: depth 16
copy_axi: mode bmc
copy_axi: depth 16
copy_drain: mode bmc
copy_drain: depth 32
copy_cover: mode cover
copy_cover: depth 30
copy_switch_cover: mode cover
copy_switch_cover: depth 24
limit_context: mode bmc
limit_context: depth 18
limit_context_cover: mode cover
limit_context_cover: depth 16
bug_copy_order: mode bmc
bug_copy_order: depth 18
bug_copy_hidden: mode bmc
bug_copy_hidden: depth 16
bug_copy_axi: mode bmc
bug_copy_axi: depth 16
bug_copy_drain: mode bmc
bug_copy_drain: depth 32
bug_limit_context: mode bmc
bug_limit_context: depth 18
dma_bug: expect fail
wr_bug: expect fail
bit: vcd_sim on

[engines]
ready: abc bmc3
read: abc scorr; bmc3
read_legal: abc scorr; bmc3
write: abc scorr; bmc3
write_legal: abc bmc3
write_wr4: abc scorr; bmc3
route: abc scorr; bmc3
drain: abc bmc3
window: smtbmc bitwuzla
window_wr4: smtbmc bitwuzla
cover: smtbmc boolector
limit: abc scorr; bmc3
limit_prove: smtbmc yices
ids: abc pdr
walk_rd: abc scorr; bmc3
walk_wr: abc bmc3
walk_wr4: abc bmc3
walk_wr_long: abc scorr; bmc3
limit_cover: smtbmc boolector
walk_cover: smtbmc boolector
walk_wr_cover: smtbmc boolector
walk_wr4_cover: smtbmc boolector
walk_wr_long_cover: smtbmc boolector
ids_cover: smtbmc yices
copy_spill: abc scorr; bmc3
copy_restore: abc scorr; bmc3
copy_hidden: abc bmc3
copy_axi: abc scorr; bmc3
copy_drain: abc bmc3
copy_cover: smtbmc yices
copy_switch_cover: smtbmc yices
limit_context: abc scorr; bmc3
limit_context_cover: smtbmc boolector
bug_copy_order: abc bmc3
bug_copy_hidden: abc bmc3
bug_copy_axi: abc bmc3
bug_copy_drain: abc bmc3
bug_limit_context: abc bmc3

[script]
# Plant one deliberate test bug in a copy of the DMA top or of a write channel
bug_copy_order: exec -expect-return 0 -- sed -f copy_order.sed rtm_dma.v > rtm_dma_bug.v
bug_copy_hidden: exec -expect-return 0 -- sed -f copy_hidden.sed rtm_dma.v > rtm_dma_bug.v
bug_copy_axi: exec -expect-return 0 -- sed -f copy_axi.sed rtm_dma.v > rtm_dma_bug.v
bug_limit_context: exec -expect-return 0 -- sed -f limit_context.sed rtm_dma.v > rtm_dma_bug.v
dma_bug: exec -expect-stdout ^5$ -- diff rtm_dma.v rtm_dma_bug.v | wc -l
dma_bug: exec -expect-return 0 -- sed s/^rtm_dma.v$/rtm_dma_bug.v/ files.f > bug_files.f
bug_copy_drain: exec -expect-return 0 -- sed -f copy_drain.sed rtm_dma_wr_chan.v > rtm_dma_wr_chan_bug.v
wr_bug: exec -expect-stdout ^5$ -- diff rtm_dma_wr_chan.v rtm_dma_wr_chan_bug.v | wc -l
wr_bug: exec -expect-return 0 -- sed s/^rtm_dma_wr_chan.v$/rtm_dma_wr_chan_bug.v/ files.f > bug_files.f

ready: read_slang -D RTM_FV_CHECK_READY -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
read: read_slang -D RTM_FV_CHECK_READ -G WR_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
read_legal: read_slang -D RTM_FV_CHECK_READ -D RTM_FV_NO_STRAY -G WR_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
write: read_slang -D RTM_FV_CHECK_WRITE -G RD_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
write_wr4: read_slang -D RTM_FV_CHECK_WRITE -G RD_CHANNELS=0 -G WR_SKIP=3 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
write_legal: read_slang -D RTM_FV_CHECK_WRITE -D RTM_FV_NO_STRAY -G RD_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
route: read_slang -D RTM_FV_CHECK_ROUTE -G WR_CHANNELS=0 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
drain: read_slang -D RTM_FV_CHECK_DRAIN -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
window: read_slang -D RTM_FV_WINDOW -G SPAD_KIB=32 -G MAX_ROW_BYTES=128 --top rtm_dma_fv -f files.f
window_wr4: read_slang -D RTM_FV_WINDOW -G WR_SKIP=3 -G SPAD_KIB=32 -G MAX_ROW_BYTES=128 --top rtm_dma_fv -f files.f
cover: read_slang -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
limit: read_slang -D RTM_FV_LIMIT -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
limit_prove: read_slang -D RTM_FV_LIMIT -G RD_FIFO_DEPTH=64 -G LIMIT_MASK=63 -G MAX_ROW_BYTES=512 --top rtm_dma_burst_fv -f files.f
walk_rd: read_slang -D RTM_FV_WALK -G RD_FIFO_DEPTH=64 -G WALK_CHANNEL=5 -G MIN_ROW_BYTES=480 -G MAX_ROW_BYTES=544 --top rtm_dma_burst_fv -f files.f
walk_wr: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=9 -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
walk_wr4: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=10 -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
walk_wr_long: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=9 -G MIN_ROW_BYTES=480 -G MAX_ROW_BYTES=512 -G MAX_ROWS=1 --top rtm_dma_burst_fv -f files.f
ids: read_slang -D RTM_FV_IDS -G MAX_ROW_BYTES=64 -G MAX_ROWS=2 --top rtm_dma_burst_fv -f files.f
limit_cover: read_slang -D RTM_FV_LIMIT -G LIMIT_REACH=1 -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
walk_cover: read_slang -D RTM_FV_WALK -G RD_FIFO_DEPTH=64 -G WALK_CHANNEL=5 -G MIN_ROW_BYTES=480 -G MAX_ROW_BYTES=544 --top rtm_dma_burst_fv -f files.f
walk_wr_cover: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=9 -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
walk_wr4_cover: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=10 -G MAX_ROW_BYTES=64 --top rtm_dma_burst_fv -f files.f
walk_wr_long_cover: read_slang -D RTM_FV_WALK -G WALK_CHANNEL=9 -G MIN_ROW_BYTES=480 -G MAX_ROW_BYTES=512 -G MAX_ROWS=1 --top rtm_dma_burst_fv -f files.f
ids_cover: read_slang -D RTM_FV_IDS -G MAX_ROW_BYTES=64 -G MAX_ROWS=2 --top rtm_dma_burst_fv -f files.f
copy_spill: read_slang -D RTM_FV_COPY -D RTM_FV_COPY_LOSSLESS -G RD_CHANNELS=6 -G COPY_ONLY=1 -G DIRECTION=1 -G MAX_ROWS=1 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
copy_restore: read_slang -D RTM_FV_COPY -D RTM_FV_COPY_LOSSLESS -G RD_CHANNELS=6 -G COPY_ONLY=1 -G DIRECTION=2 -G MAX_ROWS=1 -G MAX_ROW_BYTES=128 --top rtm_dma_fv -f files.f
copy_hidden: read_slang -D RTM_FV_COPY -G RD_CHANNELS=6 -G MAX_ROWS=1 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
copy_axi: read_slang -D RTM_FV_COPY -G RD_CHANNELS=6 -G MAX_ROWS=1 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
copy_drain: read_slang -D RTM_FV_COPY -D RTM_FV_COPY_FAIR -G RD_CHANNELS=6 -G COPY_ONLY=1 -G MAX_ROWS=1 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
copy_cover: read_slang -D RTM_FV_COPY -D RTM_FV_COPY_FAIR -G RD_CHANNELS=6 -G COPY_ONLY=1 -G MAX_ROWS=1 -G MAX_ROW_BYTES=128 --top rtm_dma_fv -f files.f
copy_switch_cover: read_slang -D RTM_FV_COPY -D RTM_FV_COPY_FAIR -G RD_CHANNELS=6 -G COPY_ONLY=1 -G MAX_ROWS=1 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f files.f
limit_context: read_slang -D RTM_FV_LIMIT -G MAX_RD_OUT=2 -G MAX_ROW_BYTES=64 -G CONTEXT_FREE=1 --top rtm_dma_burst_fv -f files.f
limit_context_cover: read_slang -D RTM_FV_LIMIT -G MAX_RD_OUT=2 -G MAX_ROW_BYTES=64 -G CONTEXT_FREE=1 --top rtm_dma_burst_fv -f files.f
bug_copy_order: read_slang -D RTM_FV_COPY -D RTM_FV_COPY_LOSSLESS -G RD_CHANNELS=6 -G COPY_ONLY=1 -G DIRECTION=2 -G MAX_ROWS=1 -G MAX_ROW_BYTES=128 --top rtm_dma_fv -f bug_files.f
bug_copy_hidden: read_slang -D RTM_FV_COPY -G RD_CHANNELS=6 -G MAX_ROWS=1 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f bug_files.f
bug_copy_axi: read_slang -D RTM_FV_COPY -G RD_CHANNELS=6 -G MAX_ROWS=1 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f bug_files.f
bug_copy_drain: read_slang -D RTM_FV_COPY -D RTM_FV_COPY_FAIR -G RD_CHANNELS=6 -G COPY_ONLY=1 -G MAX_ROWS=1 -G MAX_ROW_BYTES=64 --top rtm_dma_fv -f bug_files.f
bug_limit_context: read_slang -D RTM_FV_LIMIT -G MAX_RD_OUT=2 -G MAX_ROW_BYTES=64 -G CONTEXT_FREE=1 --top rtm_dma_burst_fv -f bug_files.f
~burst: prep -top rtm_dma_fv
burst: prep -top rtm_dma_burst_fv

# Keep the copy assertions of the task, and fail on a pattern that matches fewer
keep_order: select -set keep c:*a_copy_one_port c:*a_copy_created c:*a_copy_order c:*a_copy_drained
keep_order: select -assert-count 8 @keep
keep_hidden: select -set keep c:*a_copy_rd_hidden c:*a_copy_wr_hidden
keep_hidden: select -assert-count 2 @keep
keep_axi: select -set keep c:*a_copy_*_limit c:*a_copy_w_after_aw c:*a_copy_*_context c:*a_copy_*_id
keep_axi: select -assert-count 7 @keep
keep_drain: select -set keep c:*a_copy_progress
keep_drain: select -assert-count 1 @keep
keep_port: select -set keep c:*a_rd_limit c:*a_ar_held c:*a_ar_context
keep_port: select -assert-count 3 @keep
copy_check: chformal -assert -remove t:$check @keep %d
keep_port: chformal -assert -remove t:$check @keep %d
copy_check: chformal -cover -remove
copy_cover: chformal -assert -remove
copy_cover: chformal -cover -remove c:*c_copy_switched
copy_cover: select -assert-count 3 t:$check r:FLAVOR=cover %i
copy_switch_cover: chformal -assert -remove
copy_switch_cover: chformal -cover -remove c:*c_copy_both c:*c_restore_done c:*c_spill_done
copy_switch_cover: select -assert-count 1 t:$check r:FLAVOR=cover %i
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
rtm_dma_copy_fv.sv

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
formal/dma/rtm_dma_copy_fv.sv

[file copy_order.sed]
/^      assign rd_stream_ready\[SOURCE\] = copy_reg ? in_ready : m_rd_ready\[SOURCE\];/{
i\
      // Deliberate test bug: the read channel of a copy pops a beat while the copy slice is full
s/copy_reg ? in_ready :/copy_reg ? 1'b1 :/
}

[file copy_hidden.sed]
/^      assign m_rd_valid\[SOURCE\] = rd_stream_valid\[SOURCE\] & ~copy_reg;/{
i\
      // Deliberate test bug: the datapath sees the beats of a copy
s/ & ~copy_reg;/;/
}

[file copy_axi.sed]
/^  ) u_aw (/,/^  );/{
/^      .id_context(context_reg),/{
i\
      // Deliberate test bug: the AW bursts of a copy carry the other context
s/(context_reg)/(context_reg ^ copy_reg)/
}
}

[file limit_context.sed]
/^      context_reg <= id_context;/{
i\
      // Deliberate test bug: the registered context never returns to 0
s/<= id_context;/<= context_reg | id_context;/
}

[file copy_drain.sed]
/^      ({{(FIFO_CNT_W - BURST_W) {1'b0}}, issue_beats} <= ready_beats_reg);/{
i\
      // Deliberate test bug: an AW waits for one beat more than its burst
s/ <= ready_beats_reg);/ < ready_beats_reg);/
}
