// Cover points of the top-level test plan

`ifdef RTM_COVERAGE
covergroup rtm_cg_pass with function sample(int kind, int level);
  cp_kind: coverpoint kind {
    bins first_solve = {RTM_PASS_SOLVE0};
    bins later_solve = {RTM_PASS_SOLVE};
    bins final_pass = {RTM_PASS_FINAL};
    bins prop = {RTM_PASS_PROP};
    bins zero = {RTM_PASS_ZERO};
  }
  cp_level: coverpoint level {bins level[] = {[1:4]};}
  kind_by_level: cross cp_kind, cp_level;
endgroup

covergroup rtm_cg_outcome with function sample(int outcome, int flags);
  cp_outcome: coverpoint outcome {
    bins done = {RTM_OUT_DONE};
    bins error = {RTM_OUT_ERROR};
    bins aborted = {RTM_OUT_ABORTED};
  }
  cp_flags: coverpoint flags {
    bins flow = {0};
    bins sequence_start = {1};
    bins deadline_with_flow = {2};
    bins deadline_no_flow = {3};
  }
endgroup

// Descriptor errors report channel 0 in ERR_STATUS, so only AXI errors
// sample the channel
covergroup rtm_cg_error with function sample(int code, int channel, bit axi);
  cp_code: coverpoint code {
    bins size = {RTM_ERR_SIZE};
    bins levels = {RTM_ERR_LEVELS};
    bins align = {RTM_ERR_ALIGN};
    bins cap = {RTM_ERR_CAP};
    bins mode = {RTM_ERR_MODE};
    bins kernel = {RTM_ERR_KERNEL};
    bins alpha = {RTM_ERR_ALPHA};
    bins axi_read = {RTM_ERR_AXI_READ};
    bins axi_write = {RTM_ERR_AXI_WRITE};
  }
  cp_source: coverpoint axi {
    bins descriptor = {0};
    bins axi = {1};
  }
  cp_channel: coverpoint channel iff (axi) {bins channel[] = {[0:9]};}
endgroup

covergroup rtm_cg_deadline with function sample(int kind, int level);
  cp_kind: coverpoint kind {
    bins first_solve = {RTM_PASS_SOLVE0};
    bins later_solve = {RTM_PASS_SOLVE};
    bins final_pass = {RTM_PASS_FINAL};
    bins prop = {RTM_PASS_PROP};
    bins zero = {RTM_PASS_ZERO};
  }
  cp_level: coverpoint level {bins level[] = {[1:4]};}
  kind_by_level: cross cp_kind, cp_level;
endgroup

covergroup rtm_cg_queue with function sample(int count, bit refused);
  cp_count: coverpoint count {
    bins empty = {0};
    bins partly = {[1:7]};
    bins full = {8};
  }
  cp_refused: coverpoint refused;
  count_by_refused: cross cp_count, cp_refused;
endgroup

covergroup rtm_cg_early with function sample(int level);
  cp_level: coverpoint level {bins level[] = {[1:4]};}
endgroup

// Preemptions of done jobs: mode in effect, the low job's pass before the
// boundary, its scratchpad image (segments: bit 0 A(3), 1 A(4), 2 B(3), 3 B(4))
// and how much of a live image its SPILL copied (2 all, 1 part, 0 none)
covergroup rtm_cg_preempt with function sample(int mode, int kind, bit striped, int segments,
                                               int copied);
  cp_mode: coverpoint mode {
    bins context0_high = {RTM_SCHED_CTX0_HIGH};
    bins context1_high = {RTM_SCHED_CTX1_HIGH};
  }
  cp_kind: coverpoint kind {
    bins pyr = {RTM_PASS_PYR};
    bins first_solve = {RTM_PASS_SOLVE0};
    bins later_solve = {RTM_PASS_SOLVE};
    bins final_pass = {RTM_PASS_FINAL};
    bins prop = {RTM_PASS_PROP};
    bins zero = {RTM_PASS_ZERO};
  }
  cp_striped: coverpoint striped {bins striped = {1};}
  cp_image: coverpoint segments {
    bins none = {0};
    bins block = {1, 2};
    bins flow = {4, 8};
    bins both = {9};
  }
  mode_by_image: cross cp_mode, cp_image;
  cp_copied: coverpoint copied {
    bins whole = {2};
    bins unsaved_part = {1};
    bins saved = {0};
  }
endgroup

covergroup rtm_cg_copy with function sample(bit spill, bit restore);
  cp_spill: coverpoint spill {bins seen = {1};}
  cp_restore: coverpoint restore {bins seen = {1};}
endgroup

covergroup rtm_cg_ctx_abort with function sample(bit global_abort, bit preempted);
  cp_global: coverpoint global_abort {bins one_context = {0}; bins both = {1};}
  cp_preempted: coverpoint preempted {bins running = {0}; bins preempted = {1};}
endgroup
`endif

class rtm_coverage;
`ifdef RTM_COVERAGE
  rtm_cg_pass     pass_cg = new();
  rtm_cg_outcome  outcome_cg = new();
  rtm_cg_error    error_cg = new();
  rtm_cg_deadline deadline_cg = new();
  rtm_cg_queue    queue_cg = new();
  rtm_cg_early    early_cg = new();
  rtm_cg_preempt  preempt_cg = new();
  rtm_cg_copy     copy_cg = new();
  rtm_cg_ctx_abort ctx_abort_cg = new();
`endif

  // Sample a done record through its rebuilt pass list
  function void sample_plan(rtm_plan plan, bit [31:0] status);
`ifdef RTM_COVERAGE
    foreach (plan.passes[i])
      if (plan.passes[i].kind != RTM_PASS_PYR) pass_cg.sample(plan.passes[i].kind, plan.passes[i].level);
    if (plan.deadline) deadline_cg.sample(plan.refused.kind, plan.refused.level);
    for (int l = 1; l <= 4; l++) if (status[RTM_CQS_EARLY_LSB+l-1]) early_cg.sample(l);
`endif
  endfunction

  function void sample_outcome(int outcome, bit [31:0] status);
`ifdef RTM_COVERAGE
    int flags = 0;
    if (status[RTM_CQS_SEQ_START]) flags = 1;
    else if (status[RTM_CQS_DEADLINE]) flags = status[RTM_CQS_NO_FLOW] ? 3 : 2;
    outcome_cg.sample(outcome, flags);
`endif
  endfunction

  function void sample_descriptor_error(int code);
`ifdef RTM_COVERAGE
    error_cg.sample(code, 0, 1'b0);
`endif
  endfunction

  function void sample_axi_error(int code, int channel);
`ifdef RTM_COVERAGE
    error_cg.sample(code, channel, 1'b1);
`endif
  endfunction

  function void sample_queue(int count, bit refused);
`ifdef RTM_COVERAGE
    queue_cg.sample(count, refused);
`endif
  endfunction

  function void sample_preemption(int mode, int kind, int level, bit striped, int segments,
                                  int copied);
`ifdef RTM_COVERAGE
    preempt_cg.sample(mode, kind, striped, segments, copied);
`endif
  endfunction

  function void sample_copies(bit spill, bit restore);
`ifdef RTM_COVERAGE
    copy_cg.sample(spill, restore);
`endif
  endfunction

  function void sample_abort(bit global_abort, bit preempted);
`ifdef RTM_COVERAGE
    ctx_abort_cg.sample(global_abort, preempted);
`endif
  endfunction
endclass
