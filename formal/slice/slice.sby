[tasks]
prove
cover
bug_ready bug_files
bug_entry bug_files

[options]
prove: mode prove
bug_files: mode prove
cover: mode cover
cover: depth 8
bug_ready: expect fail
bug_entry: expect error

[engines]
prove: abc pdr
bug_files: abc pdr
cover: smtbmc yices

[script]
# Plant the test bugs in a copy of the slice and check the copy differs
bug_ready: exec -expect-return 0 -- sed -f ready.sed rtm_dma_slice.v > rtm_dma_slice_bug.v
bug_ready: exec -expect-stdout ^4$ -- diff rtm_dma_slice.v rtm_dma_slice_bug.v | wc -l
bug_entry: exec -expect-return 0 -- sed -f entry.sed rtm_dma_slice.v > rtm_dma_slice_bug.v
bug_entry: exec -expect-stdout ^4$ -- diff rtm_dma_slice.v rtm_dma_slice_bug.v | wc -l

# Fail unless the ready of the consumer reaches exactly the occupancy flops and the read pointer
~bug_files: read -formal rtm_dma_slice.v
bug_files: read -formal rtm_dma_slice_bug.v
prep -top rtm_dma_slice
select -set ready_cone rtm_dma_slice/w:m_ready %coe* rtm_dma_slice/w:m_ready %d
select -set ready_flops @ready_cone %co1:+[D,EN,SRST] rtm_dma_slice/t:$*dff* %i
select -set ready_regs @ready_flops %co1:+[Q] rtm_dma_slice/w:* %i
log slice: registers behind the consumer ready
select -list @ready_regs
select -assert-none @ready_regs rtm_dma_slice/w:valid_reg rtm_dma_slice/w:ready_reg %u rtm_dma_slice/w:rd_ptr_reg %u %d
select -assert-count 3 @ready_flops
select -assert-count 3 @ready_regs
design -reset

~bug_files: read -formal rtm_dma_slice.v
bug_files: read -formal rtm_dma_slice_bug.v
read -formal rtm_dma_slice_fv.sv
prep -top rtm_dma_slice_fv

[files]
rtl/dma/rtm_dma_slice.v
formal/slice/rtm_dma_slice_fv.sv

[file ready.sed]
s/ready_reg  <= ~valid_reg | m_ready | (ready_reg \& ~s_valid);/ready_reg  <= ~valid_reg | m_ready | ready_reg;/

[file entry.sed]
s/if (push \&\& !wr_ptr_reg) begin/if ((push || pop) \&\& !wr_ptr_reg) begin/
