[tasks]
switch prove_tasks keep_switch product
image prove_tasks keep_image product
restore prove_tasks keep_restore product
batch prove_tasks keep_batch product
return prove_tasks keep_return product
cover cover_tasks
cover_image cover_tasks
bug_boundary prove_tasks keep_switch sched_bug
bug_take prove_tasks keep_switch job_bug
bug_spill prove_tasks keep_image job_bug
bug_restore prove_tasks keep_restore job_bug
bug_count prove_tasks keep_batch sched_bug
bug_allow prove_tasks keep_batch sched_bug
bug_close prove_tasks keep_batch sched_bug
bug_prefer prove_tasks keep_batch sched_bug

[options]
prove_tasks: mode prove
cover_tasks: mode cover
cover: depth 40
cover_image: depth 56
sched_bug: expect fail
job_bug: expect fail

[engines]
prove_tasks: abc pdr
cover_tasks: smtbmc yices

[script]
# Plant one deliberate test bug in a copy of the scheduler or the job state
bug_boundary: exec -expect-return 0 -- sed -f boundary.sed rtl/seq/rtm_seq_sched.v > rtm_seq_sched_bug.v
bug_count: exec -expect-return 0 -- sed -f count.sed rtl/seq/rtm_seq_sched.v > rtm_seq_sched_bug.v
bug_allow: exec -expect-return 0 -- sed -f allow.sed rtl/seq/rtm_seq_sched.v > rtm_seq_sched_bug.v
bug_close: exec -expect-return 0 -- sed -f close.sed rtl/seq/rtm_seq_sched.v > rtm_seq_sched_bug.v
bug_prefer: exec -expect-return 0 -- sed -f prefer.sed rtl/seq/rtm_seq_sched.v > rtm_seq_sched_bug.v
sched_bug: exec -expect-stdout ^5$ -- diff rtl/seq/rtm_seq_sched.v rtm_seq_sched_bug.v | wc -l
bug_take: exec -expect-return 0 -- sed -f take.sed rtl/seq/rtm_seq_job.v > rtm_seq_job_bug.v
bug_take: exec -expect-stdout ^5$ -- diff rtl/seq/rtm_seq_job.v rtm_seq_job_bug.v | wc -l
bug_spill: exec -expect-return 0 -- sed -f spill.sed rtl/seq/rtm_seq_job.v > rtm_seq_job_bug.v
bug_spill: exec -expect-stdout ^10$ -- diff rtl/seq/rtm_seq_job.v rtm_seq_job_bug.v | wc -l
bug_restore: exec -expect-return 0 -- sed -f restore.sed rtl/seq/rtm_seq_job.v > rtm_seq_job_bug.v
bug_restore: exec -expect-stdout ^5$ -- diff rtl/seq/rtm_seq_job.v rtm_seq_job_bug.v | wc -l

product: read_slang -I rtl rtl/seq/rtm_seq_sched.v rtl/seq/rtm_seq_saved.v rtl/seq/rtm_seq_job.v rtm_seq_sched_fv.sv --top rtm_seq_sched_fv
cover_tasks: read_slang -I rtl rtl/seq/rtm_seq_sched.v rtl/seq/rtm_seq_saved.v rtl/seq/rtm_seq_job.v rtm_seq_sched_fv.sv --top rtm_seq_sched_fv -G SHORT_STEPS=1
sched_bug: read_slang -I rtl rtm_seq_sched_bug.v rtl/seq/rtm_seq_saved.v rtl/seq/rtm_seq_job.v rtm_seq_sched_fv.sv --top rtm_seq_sched_fv
job_bug: read_slang -I rtl rtl/seq/rtm_seq_sched.v rtl/seq/rtm_seq_saved.v rtm_seq_job_bug.v rtm_seq_sched_fv.sv --top rtm_seq_sched_fv
prep -top rtm_seq_sched_fv

# Keep the assertions of the task, and fail on a pattern that matches fewer
keep_switch: select -set keep c:*a_hold_* c:*a_launch_holder c:*a_offer_free c:*a_yield_boundary c:*a_switch_quiet c:*a_preempted_first c:*a_copy_idle
keep_switch: select -assert-count 14 @keep
keep_image: select -set keep c:*a_image_saved
keep_image: select -assert-count 2 @keep
keep_restore: select -set keep c:*a_restore_first
keep_restore: select -assert-count 2 @keep
keep_batch: select -set keep c:*a_batch_* c:*a_pass_between
keep_batch: select -assert-count 6 @keep
keep_return: select -set keep c:*a_return_bound
keep_return: select -assert-count 2 @keep
prove_tasks: chformal -assert -remove t:$check @keep %d
prove_tasks: chformal -cover -remove

# Leave the two deepest covers to a task of their own
cover: chformal -cover -remove c:c_preempt_live_a c:c_restore_then_pass
cover: select -assert-count 10 t:$check r:FLAVOR=cover %i
cover_image: chformal -cover -remove t:$check c:c_preempt_live_a c:c_restore_then_pass %u %d
cover_image: select -assert-count 2 t:$check r:FLAVOR=cover %i

# Turn the out-of-range part selects of the job into free values, which the
# aiger flow of abc needs
techmap t:$shiftx
setundef -anyseq

[files]
rtl
formal/sched/rtm_seq_sched_fv.sv

[file boundary.sed]
/^  wire preempt = (state_reg == SCH_RUN) && at_bound\[owner\] && /{
i\
  // Deliberate test bug: preempt without waiting for a pass boundary
s/ && at_bound\[owner\]//
}

[file count.sed]
/^              batch_reg <= batch_reg - 5'd1;/{
i\
              // Deliberate test bug: the batch counts up
s/batch_reg - 5'd1/batch_reg + 5'd1/
}

[file allow.sed]
/^      allow_reg <= (allow_reg & ~yielded) | launch_pass | take;/{
i\
      // Deliberate test bug: a preemption does not clear the allowed flag
s/(allow_reg & ~yielded)/allow_reg/
}

[file close.sed]
/^      if (abort_cmd\[0\] || abort_cmd\[1\]) begin/{
i\
      // Deliberate test bug: an abort leaves the batch count
s/abort_cmd\[0\] || abort_cmd\[1\]/1'b0/
}

[file prefer.sed]
/^            \/\/ stays on the context that was offered the engine$/{
n
i\
            // Deliberate test bug: an offer that is not taken keeps the preference
s/prefer_reg <= other;/prefer_reg <= prefer_reg;/
}

[file take.sed]
/^  assign desc_ready = (state_reg == S_IDLE) && offer/{
i\
  // Deliberate test bug: a preempted job state also takes a descriptor
s/(state_reg == S_IDLE)/((state_reg == S_IDLE) || (state_reg == S_PREEMPTED))/
}

[file spill.sed]
/^          if (yield_cmd && spill_needed && !saved_reg) begin/{
i\
          // Deliberate test bug: the SPILL decision ignores segment A
s/spill_needed/live_b/
}
/^  assign yielded = (state_reg == S_DECIDE) && yield_cmd && !(spill_needed && !saved_reg)/{
i\
  // Deliberate test bug: the SPILL decision ignores segment A
s/spill_needed/live_b/
}

[file restore.sed]
/^          end else if (saved_reg) begin/{
i\
          // Deliberate test bug: the RESTORE runs only for an image with segment A
s/(saved_reg)/(saved_reg \&\& live_a)/
}
