[tasks]
final stall pair_files
solve stall pair_files
final_tall rate pair_files
solve_tall rate pair_files
final_skew rate pair_files
solve_skew rate pair_files
final_w10 rate pair_files
final_w11 rate pair_files
final_w12 rate pair_files
final_w13 rate pair_files
final_w15 rate pair_files
final_w16 rate pair_files
route_final route pair_files
route_solve route pair_files
cover cover_files
bug_depth bug bug_files
start_final pdr
start_solve pdr
stages_final route
stages_solve route
bug_lead bug lead_files
chain_feed feed chain_only
bug_feed bug feed_bug chain_only
hold quiet
bug_hold bug quiet

[options]
stall: mode bmc
stall: depth 140
rate: mode bmc
final_tall: depth 322
solve_tall: depth 227
final_skew: depth 287
solve_skew: depth 402
final_w10: depth 312
final_w11: depth 331
final_w12: depth 350
final_w13: depth 369
final_w15: depth 407
final_w16: depth 426
route: mode bmc
pdr: mode prove
feed: mode prove
quiet: mode bmc
quiet: depth 14
feed: depth 3
route: depth 147
cover: mode cover
cover: depth 200
bug: mode bmc
bug_depth: depth 287
bug_lead: depth 60
bug_feed: depth 30
bug: expect fail

[engines]
stall: smtbmc yices
rate: abc bmc3
route: smtbmc yices
cover: smtbmc yices
bug_depth: abc bmc3
bug_lead: smtbmc yices
bug_feed: smtbmc yices
feed: smtbmc yices
quiet: smtbmc yices
pdr: abc pdr

[script]
final: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=3 -G STALL_MAX=1 -G PAIRS=2 -G FLAGS=0 -G ACC=0
solve: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=2 -G HEIGHT=3 -G STALL_MAX=1 -G PAIRS=2 -G FLAGS=0 -G ACC=0
final_tall: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=8 -G STALL_MAX=8 -G PERIODIC=1 -G REC_GAP=1 -G PAIRS=2 -G FLAGS=0 -G PASS_MAX=320
solve_tall: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=2 -G HEIGHT=8 -G STALL_MAX=8 -G PERIODIC=1 -G REC_GAP=1 -G PAIRS=2 -G FLAGS=0 -G PASS_MAX=225
final_skew: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G WIDTH=9 -G HEIGHT=19 -G STALL_MAX=0 -G PAIRS=2 -G FLAGS=0 -G PASS_MAX=285
solve_skew: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=2 -G WIDTH=9 -G HEIGHT=19 -G STALL_MAX=8 -G PERIODIC=1 -G REC_GAP=1 -G PAIRS=2 -G FLAGS=0 -G PASS_MAX=400
final_w10: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G WIDTH=10 -G HEIGHT=19 -G STALL_MAX=0 -G PAIRS=2 -G FLAGS=1 -G PASS_MAX=310
final_w11: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G WIDTH=11 -G HEIGHT=19 -G STALL_MAX=0 -G PAIRS=2 -G FLAGS=1 -G PASS_MAX=329
final_w12: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G WIDTH=12 -G HEIGHT=19 -G STALL_MAX=0 -G PAIRS=2 -G FLAGS=1 -G PASS_MAX=348
final_w13: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G WIDTH=13 -G HEIGHT=19 -G STALL_MAX=0 -G PAIRS=2 -G FLAGS=1 -G PASS_MAX=367
final_w15: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G WIDTH=15 -G HEIGHT=19 -G STALL_MAX=0 -G PAIRS=2 -G FLAGS=1 -G PASS_MAX=405
final_w16: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G WIDTH=16 -G HEIGHT=19 -G STALL_MAX=0 -G PAIRS=2 -G FLAGS=1 -G PASS_MAX=424
route_final: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv rtm_iter_pair_feed.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=3 -G STALL_MAX=0 -G PAIRS=3 -G FLAGS=1 -G ROUTE=1 -G PASS_MAX=145
route_solve: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv rtm_iter_pair_feed.sv --top rtm_iter_pair_fv -G KIND=2 -G HEIGHT=3 -G STALL_MAX=0 -G PAIRS=3 -G FLAGS=1 -G ROUTE=1 -G PASS_MAX=145
start_final: read_slang -I rtl -D RTM_FV_START rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv rtm_iter_feed_check.sv rtm_iter_pair_stages.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=3 -G STALL_MAX=1 -G PAIRS=2 -G FLAGS=0 -G PROGRESS=0
start_solve: read_slang -I rtl -D RTM_FV_START rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv rtm_iter_feed_check.sv rtm_iter_pair_stages.sv --top rtm_iter_pair_fv -G KIND=2 -G HEIGHT=3 -G STALL_MAX=1 -G PAIRS=2 -G FLAGS=0 -G PROGRESS=0
stages_final: read_slang -I rtl -D RTM_FV_ROUTE=1 rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv rtm_iter_pair_feed.sv rtm_iter_feed_check.sv rtm_iter_pair_stages.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=3 -G STALL_MAX=0 -G PAIRS=3 -G FLAGS=1 -G ROUTE=1 -G PASS_MAX=145
stages_solve: read_slang -I rtl -D RTM_FV_ROUTE=1 rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv rtm_iter_pair_feed.sv rtm_iter_feed_check.sv rtm_iter_pair_stages.sv --top rtm_iter_pair_fv -G KIND=2 -G HEIGHT=3 -G STALL_MAX=0 -G PAIRS=3 -G FLAGS=1 -G ROUTE=1 -G PASS_MAX=145
cover_files: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv rtm_iter_pair_cover.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=3 -G STALL_MAX=1 -G PAIRS=1 -G FLAGS=0

# Plant the test bug in a copy of the solver and check the copy differs
bug_depth: exec -expect-return 0 -- sed -f pair_depth.sed rtl/iter/rtm_iter.v > rtm_iter_bug.v
bug_depth: exec -expect-stdout ^4$ -- diff rtl/iter/rtm_iter.v rtm_iter_bug.v | wc -l
bug_lead: exec -expect-return 0 -- sed -f lead_skew.sed rtl/iter/rtm_iter_chain.v > rtm_iter_chain_bug.v
bug_lead: exec -expect-stdout ^4$ -- diff rtl/iter/rtm_iter_chain.v rtm_iter_chain_bug.v | wc -l
bug_feed: exec -expect-return 0 -- sed -f row_flag.sed rtl/iter/rtm_iter_chain.v > rtm_iter_chain_bug.v
bug_feed: exec -expect-stdout ^4$ -- diff rtl/iter/rtm_iter_chain.v rtm_iter_chain_bug.v | wc -l
bug_hold: exec -expect-return 0 -- sed -f hold_take.sed rtl/iter/rtm_iter.v > rtm_iter_bug.v
bug_hold: exec -expect-stdout ^4$ -- diff rtl/iter/rtm_iter.v rtm_iter_bug.v | wc -l
bug_files: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtl/iter/rtm_iter_gdelay.v rtl/iter/rtm_iter_chain.v rtl/iter/rtm_iter_pair_fifo.v rtm_iter_bug.v rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G WIDTH=9 -G HEIGHT=19 -G STALL_MAX=0 -G PAIRS=2 -G FLAGS=0 -G PASS_MAX=285
hold: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=3 -G STALL_MAX=1 -G PAIRS=2 -G START=4 -G PROGRESS=0
bug_hold: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtl/iter/rtm_iter_gdelay.v rtl/iter/rtm_iter_chain.v rtl/iter/rtm_iter_pair_fifo.v rtm_iter_bug.v rtm_iter_pair_fv.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=3 -G STALL_MAX=1 -G PAIRS=2 -G START=4 -G PROGRESS=0
lead_files: read_slang -I rtl -D RTM_FV_ROUTE=1 rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtl/iter/rtm_iter_gdelay.v rtm_iter_chain_bug.v rtl/iter/rtm_iter_pair_fifo.v rtl/iter/rtm_iter.v rtm_iter_pair_fv.sv rtm_iter_feed_check.sv rtm_iter_pair_stages.sv --top rtm_iter_pair_fv -G KIND=3 -G HEIGHT=3 -G STALL_MAX=0 -G PAIRS=3 -G FLAGS=1 -G ROUTE=1 -G PASS_MAX=145

# Prove the feed on one chain alone. Cut its stages out, so that its tail is
# free in every clock.
feed: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_iter_feed_check.sv rtm_iter_chain_feed_fv.sv --top rtm_iter_chain_feed_fv
feed: prep -top rtm_iter_chain_feed_fv
feed: cutpoint w:u_chain.tail_valid w:u_chain.tail_eol w:u_chain.tail_eof
feed_bug: read_slang -I rtl rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtl/iter/rtm_iter_gdelay.v rtm_iter_chain_bug.v rtm_iter_feed_check.sv rtm_iter_chain_feed_fv.sv --top rtm_iter_chain_feed_fv -G LEMMAS=0
feed_bug: prep -top rtm_iter_chain_feed_fv
feed_bug: cutpoint w:u_chain.tail_valid w:u_chain.tail_eol w:u_chain.tail_eof

# Keep the control only. The checks read no du or gradient bit but the low
# byte that ROUTE follows, so splitting the wide cells lets the datapath drop.
~chain_only: prep -top rtm_iter_pair_fv
flatten
memory_map
opt -fast
splitcells
opt_clean -purge
opt -fast
splitcells
opt_clean -purge

[files]
rtl
formal/iter_pair/rtm_iter_pair_fv.sv
formal/iter_pair/rtm_iter_pair_cover.sv
formal/iter_pair/rtm_iter_pair_feed.sv
formal/iter_pair/rtm_iter_feed_check.sv
formal/iter_pair/rtm_iter_pair_stages.sv
formal/iter_pair/rtm_iter_chain_feed_fv.sv

[file pair_depth.sed]
s/^  localparam integer PAIR0_DEPTH = .*$/  localparam integer PAIR0_DEPTH = HALF_LINE;/

[file lead_skew.sed]
s/^  assign chain_data\[31:0\] = lead_data\[LEAD\];$/  assign chain_data[31:0] = lead_data[LEAD-1];/

[file hold_take.sed]
s/^  wire c0_live = c0_m_valid & ~chain_hold;$/  wire c0_live = c0_m_valid;/

[file row_flag.sed]
s/^      lead_eol <= {lead_eol\[LEAD-1:0\], head_col_last};$/      lead_eol <= {lead_eol[LEAD-1:0], head_last};/
