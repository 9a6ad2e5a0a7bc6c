[tasks]
w4h2 control
w4h3 control
w8h2 control
w10h3 control
w8h3 control
cover
stall stall_files
stall_cover stall_files
bug_count bug bug_files
bug_shift bug bug_files

[options]
control: mode bmc
w4h2: depth 64
w4h3: depth 72
w8h2: depth 80
w10h3: depth 100
w8h3: depth 90
cover: mode cover
cover: depth 90
stall: mode prove
stall_cover: mode cover
stall_cover: depth 80
bug: mode bmc
bug_count: depth 40
bug_shift: depth 60
bug: expect fail

[engines]
control: abc bmc3
cover: smtbmc bitwuzla
stall: abc pdr
stall_cover: smtbmc bitwuzla
bug: smtbmc bitwuzla

[script]
w4h2: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=4 -G MAX_WIDTH=4 -G MIN_ROWS=2 -G MAX_ROWS=2 -G STALLS=0
w4h3: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=4 -G MAX_WIDTH=4 -G MIN_ROWS=3 -G MAX_ROWS=3 -G STALLS=0
w8h2: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=8 -G MAX_WIDTH=8 -G MIN_ROWS=2 -G MAX_ROWS=2 -G STALLS=0
w10h3: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G LINE_W=10 -G MIN_WIDTH=10 -G MAX_WIDTH=10 -G MIN_ROWS=3 -G MAX_ROWS=3 -G STALLS=0
w8h3: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G LINE_W=10 -G MIN_WIDTH=8 -G MAX_WIDTH=8 -G MIN_ROWS=3 -G MAX_ROWS=3 -G STALLS=0
cover: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=4 -G MAX_WIDTH=4 -G MIN_ROWS=2 -G MAX_ROWS=2 -G STALLS=0
stall_files: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=4 -G MAX_WIDTH=4 -G MIN_ROWS=2 -G MAX_ROWS=2 -G STALLS=1 -G MARK_DATA=1

# Plant the test bug in a copy of the stage and check the copy differs
bug_count: exec -expect-return 0 -- sed -f count_stall.sed rtl/iter/rtm_iter_stage.v > rtm_iter_stage_bug.v
bug_count: exec -expect-stdout ^4$ -- diff rtl/iter/rtm_iter_stage.v rtm_iter_stage_bug.v | wc -l
bug_shift: exec -expect-return 0 -- sed -f shift_stall.sed rtl/iter/rtm_iter_stage.v > rtm_iter_stage_bug.v
bug_shift: exec -expect-stdout ^12$ -- diff rtl/iter/rtm_iter_stage.v rtm_iter_stage_bug.v | wc -l
bug_files: read_slang -I rtl rtl/common/rtm_ram_1r1w.v rtm_iter_stage_bug.v rtm_iter_chain_fv.sv --top rtm_iter_chain_fv -G MIN_WIDTH=4 -G MAX_WIDTH=4 -G MIN_ROWS=2 -G MAX_ROWS=2 -G STALLS=1 -G MARK_DATA=1

prep -top rtm_iter_chain_fv
flatten
cutpoint rtm_iter_chain_fv/w:u_first.out_data_reg

[files]
rtl
formal/iter_chain/rtm_iter_chain_fv.sv

[file count_stall.sed]
s/end else if (en_reg \&\& take) begin/end else if (take) begin/

[file shift_stall.sed]
/^      for (step = STEP_A1 + 1; step <= STEP_OUT; step = step + 1) begin$/,+2d
/^  reg \[31:0\] centre_pipe\[STEP_A1:STEP_OUT\];$/a\
  integer shift_step;\
\
  always @(posedge clk) begin\
    for (shift_step = STEP_A1 + 1; shift_step <= STEP_OUT; shift_step = shift_step + 1) begin\
      centre_pipe[shift_step] <= centre_pipe[shift_step-1];\
    end\
  end
