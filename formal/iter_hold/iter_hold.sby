[tasks]
stage hold one_stage
chain hold
bug_s_reg hold one_stage bug_files
bug_new_reg hold one_stage bug_files

[options]
hold: mode prove
hold: depth 2
bug_s_reg: expect fail
bug_new_reg: expect error

[engines]
smtbmc bitwuzla

[script]
stage: read_slang -I rtl -I . rtl/common/rtm_ram_1r1w.v rtl/iter/rtm_iter_stage.v rtm_ram_1r1w_hold_check.sv rtm_iter_stage_hold_check.sv --top rtm_iter_stage -G LINE_W=4 -G DIM_W=4
chain: read_slang -I rtl -I . rtl/common/rtm_fifo.v rtl/common/rtm_ram_1r1w.v -f rtl/iter/files.f rtm_ram_1r1w_hold_check.sv rtm_iter_stage_hold_check.sv rtm_iter_hold_check.sv --top rtm_iter_chain -G STAGES=2 -G CHAIN_W=4 -G OUT_DEPTH=4

# Plant the test bug in a copy of the stage and check the copy differs
bug_s_reg: exec -expect-return 0 -- sed -f s_reg.sed rtl/iter/rtm_iter_stage.v > rtm_iter_stage_bug.v
bug_s_reg: exec -expect-stdout ^4$ -- diff rtl/iter/rtm_iter_stage.v rtm_iter_stage_bug.v | wc -l
bug_new_reg: exec -expect-return 0 -- sed -f new_reg.sed rtl/iter/rtm_iter_stage.v > rtm_iter_stage_bug.v
bug_new_reg: exec -expect-stdout ^12$ -- diff rtl/iter/rtm_iter_stage.v rtm_iter_stage_bug.v | wc -l
bug_files: read_slang -I rtl -I . rtl/common/rtm_ram_1r1w.v rtm_iter_stage_bug.v rtm_ram_1r1w_hold_check.sv rtm_iter_stage_hold_check.sv --top rtm_iter_stage -G LINE_W=4 -G DIM_W=4

prep
memory_map
opt_expr -keepdc
opt_clean

# Collect the flops and those a hold check samples. A flop counts as sampled
# when its output feeds a checker register named *_last_reg.
select -set flops */t:$*dff*
select -set checkers @flops */*u_hold_check.* %i
select -set sampled @flops */*u_hold_check.*_last_reg %i %ci:+[D] */w:* %i %ci:+[Q] @flops %i

# Name the flops that may change in a stall: the enables, which are checked
# to follow their next values
one_stage: select -set free */w:en_reg %ci:+[Q] @flops %i
chain: select -set free */w:*.u_stage.en_reg */w:advance_reg %u %ci:+[Q] @flops %i

# Add the FIFOs, whose push and pop are checked instead
chain: select -set free @free @flops */*u_in_fifo.* %i %u @flops */*u_out_fifo.* %i %u

# Add the accumulator, which takes no record in a stall and drains those it
# took before
chain: select -set free @free */w:acc1_valid_reg */w:acc1_last_reg %u */w:diff_u_reg %u */w:diff_v_reg %u */w:neg_u_reg %u */w:neg_v_reg %u */w:pair_reg %u %ci:+[Q] @flops %i %u
chain: select -set free @free */w:acc2_valid_reg */w:acc2_last_reg %u */w:acc3_last_reg %u */w:acc_lo_reg %u */w:acc_carry_reg %u */w:acc_hi_reg %u */w:acc_valid_reg %u %ci:+[Q] @flops %i %u

# Fail on a flop that is neither sampled nor named above
log hold check: flops of the design and the checkers, flops sampled, flops free
select -count @flops
select -count @sampled
select -count @free
select -assert-min 1 @sampled
select -assert-none @flops @checkers %d @sampled %d @free %d

[files]
rtl
formal/iter_hold/rtm_iter_hold_regs.svh
formal/iter_hold/rtm_ram_1r1w_hold_check.sv
formal/iter_hold/rtm_iter_stage_hold_check.sv
formal/iter_hold/rtm_iter_hold_check.sv

[file s_reg.sed]
/Add It and round to S/,/s_reg <= /s/if (en_reg) begin/if (1'b1) begin/

[file new_reg.sed]
s/^      out_data_reg <= {next_sat_v, next_sat_u};/      out_data_reg <= next_data_reg;/
/^  reg \[31:0\] out_data_reg;/a\
  reg [31:0] next_data_reg;\
\
  always @(posedge clk) begin\
    if (en_reg) begin\
      next_data_reg <= {next_sat_v, next_sat_u};\
    end\
  end
