// Cover points of the top-level test plan

// Division of a level between the two chains
localparam int RTM_LAYOUT_ALONE = 0;
localparam int RTM_LAYOUT_EVEN = 1;
localparam int RTM_LAYOUT_UNEVEN = 2;
localparam int RTM_LAYOUT_STRIPED = 3;
localparam int RTM_LAYOUT_STRIPE_ALONE = 4;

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
  cp_channel: coverpoint channel iff (axi) {bins channel[] = {[0:10]};}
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

// Iterating passes of a two-chain build: how the level is divided, the
// joined passes, and fused final passes whose chains lag by a part row
covergroup rtm_cg_pair with function sample(int kind, int layout, bit lag_part_row);
  cp_layout: coverpoint layout {
    bins first_chain_alone = {RTM_LAYOUT_ALONE};
    bins even_cut = {RTM_LAYOUT_EVEN};
    bins uneven_cut = {RTM_LAYOUT_UNEVEN};
    bins striped_split = {RTM_LAYOUT_STRIPED};
    bins stripe_alone = {RTM_LAYOUT_STRIPE_ALONE};
  }
  cp_joined: coverpoint kind iff (layout == RTM_LAYOUT_EVEN || layout == RTM_LAYOUT_UNEVEN) {
    bins first_solve = {RTM_PASS_SOLVE0};
    bins final_pass = {RTM_PASS_FINAL};
  }
  cp_final_lag: coverpoint lag_part_row iff (kind == RTM_PASS_FINAL) {bins unequal_part_row = {1};}
endgroup

// WR4 bursts at the port by level
covergroup rtm_cg_wr4 with function sample(int level, bit striped);
  cp_level: coverpoint level {
    bins level1 = {1};
    bins level2 = {2};
    bins coarse = {[3:4]};
  }
  cp_striped: coverpoint striped {bins striped = {1};}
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
  rtm_cg_pair     pair_cg;
  rtm_cg_wr4      wr4_cg;
`endif

  // Create the two-chain groups in two-chain builds alone, so that the
  // one-chain builds add no unhit bins
  function new();
`ifdef RTM_COVERAGE
    if (rtm_build::chains == 2) begin
      pair_cg = new();
      wr4_cg = new();
    end
`endif
  endfunction

  // Division of a level of an iterating pass between the chains
  static function int pair_layout(int width);
    rtm_stripe_t stripes[$];
    bit any_split = 0, any_alone = 0;
    rtm_level_stripes(width, stripes);
    foreach (stripes[i]) begin
      rtm_split_t part = rtm_split_range(stripes[i].width, stripes[i].core_lo, stripes[i].core_hi);
      if (part.split) any_split = 1;
      else any_alone = 1;
    end
    if (stripes.size() > 1) return any_alone ? RTM_LAYOUT_STRIPE_ALONE : RTM_LAYOUT_STRIPED;
    if (!any_split) return RTM_LAYOUT_ALONE;
    return 2 * rtm_split_range(width, 0, width - 1).cut == width ? RTM_LAYOUT_EVEN :
        RTM_LAYOUT_UNEVEN;
  endfunction

  // The chains of an unstriped split level take ranges of unequal width,
  // and one of them lags its input by a part row
  static function bit lag_part_row(int width);
    rtm_split_t part = rtm_split_range(width, 0, width - 1);
    int range0 = part.feed0_end;
    int range1 = width - part.feed1_start;
    if (!part.split || range0 == range1) return 0;
    return rtm_chain_delta(range0) != 0 || rtm_chain_delta(range1) != 0;
  endfunction

  function void sample_wr4(int level, bit striped);
`ifdef RTM_COVERAGE
    if (wr4_cg != null) wr4_cg.sample(level, striped);
`endif
  endfunction

  // Sample a done record through its rebuilt pass list
  function void sample_plan(rtm_plan plan, bit [31:0] status);
`ifdef RTM_COVERAGE
    foreach (plan.passes[i])
      if (plan.passes[i].kind != RTM_PASS_PYR) pass_cg.sample(plan.passes[i].kind, plan.passes[i].level);
    if (pair_cg != null)
      foreach (plan.passes[i])
        if (plan.passes[i].kind inside {RTM_PASS_SOLVE0, RTM_PASS_SOLVE, RTM_PASS_FINAL}) begin
          int width = rtm_level_width(plan.job.width, plan.passes[i].level);
          pair_cg.sample(plan.passes[i].kind, pair_layout(width), lag_part_row(width));
        end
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
