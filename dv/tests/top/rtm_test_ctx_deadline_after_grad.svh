// Deadline end after a preemption at GRAD of a striped coarsest level

class rtm_test_ctx_deadline_after_grad extends rtm_test_ctx_base;
  typedef struct {
    int width;
    int height;
    int levels;
  } shape_t;

  // Jobs that ended as planned
  int reached = 0;
  int planned = 0;

  // Coarsest levels held in the scratchpad, so that GRAD leaves A(l) live
  bit in_spad;

  function new(rtm_env test_env, bit spad = 0);
    super.new(test_env);
    in_spad = spad;
    name = "ctx_deadline_after_grad";
    if (spad) name = {name, "_spad"};
  endfunction

  // Caps of 2 and a budget of the nominal PYR and GRAD and the copies that
  // the check before GRAD reserves. GRAD launches on memory that sustains
  // the pass rates. SOLVE with its write-out and copies alone exceeds the
  // budget, so the check before the first SOLVE refuses at any T.
  function rtm_job cut_job(string label, shape_t shape, output rtm_plan plan);
    rtm_job job = case_job(label, "dtex", shape.width, shape.height, shape.levels, 2);
    plan = new(env.stages, job, env.chain_w);
    plan.set_spad(env.spad_en, env.spad_kib);
    job.budget = 32'(plan.nominal(RTM_PASS_PYR, 0) + plan.nominal(RTM_PASS_GRAD, shape.levels) +
                     plan.image_reserve(RTM_PASS_GRAD, shape.levels));
    return job;
  endfunction

  // Bytes of A(l) of the coarsest level, the image that GRAD leaves live in
  // the scratchpad, or 0
  function longint grad_image(rtm_job job, int coarsest);
    if (!in_spad) return 0;
    return rtm_image_block_bytes(job.width, job.height, coarsest);
  endfunction

  // Stop where the build or the model does not give the job the test aims at
  function bit usable(rtm_job job, rtm_plan plan, int coarsest);
    rtm_plan alone;
    longint read, written;
    longint refusal = plan.nominal(RTM_PASS_SOLVE, coarsest) +
        plan.writeout_after(RTM_PASS_SOLVE, coarsest) + plan.image_reserve(RTM_PASS_SOLVE, coarsest);
    string what = $sformatf("%s, budget %0d", job.describe(), job.budget);

    // Check the build and the budget
    rtm_report::check(plan.striped(coarsest),
                      $sformatf("%s: coarsest level %0d of width %0d is striped on this build (stripe line %0d)",
                                what, coarsest, rtm_level_width(job.width, coarsest), env.stripe_w));
    rtm_report::check(plan.image_beats_after(RTM_PASS_GRAD, coarsest) * RTM_BEAT_BYTES ==
                      grad_image(job, coarsest) && has_image(job) == in_spad,
                      $sformatf("%s: GRAD%0d leaves an image of %0d bytes, A(%0d) in the scratchpad has %0d",
                                what, coarsest,
                                plan.image_beats_after(RTM_PASS_GRAD, coarsest) * RTM_BEAT_BYTES,
                                coarsest, grad_image(job, coarsest)));
    rtm_report::check(refusal > longint'(job.budget),
                      $sformatf("%s: SOLVE%0d with its write-out and copies (%0d cycles) exceeds the budget",
                                what, coarsest, refusal));
    if (!plan.striped(coarsest) || has_image(job) != in_spad ||
        plan.image_beats_after(RTM_PASS_GRAD, coarsest) * RTM_BEAT_BYTES != grad_image(job, coarsest) ||
        refusal <= longint'(job.budget))
      return 0;

    // Check the pass list of the job without a budget
    if (!model_alone(job, alone, read, written)) return 0;
    rtm_report::check(alone.passes.size() > 2 && alone.passes[1].kind == RTM_PASS_GRAD &&
                      alone.passes[1].level == coarsest && alone.passes[2].kind == RTM_PASS_SOLVE &&
                      alone.passes[2].level == coarsest,
                      $sformatf("%s: the model runs PYR, GRAD%0d and SOLVE%0d first (%s)", what,
                                coarsest, coarsest, alone.describe()));
    return alone.passes.size() > 2 && alone.passes[1].kind == RTM_PASS_GRAD &&
        alone.passes[2].kind == RTM_PASS_SOLVE;
  endfunction

  // The record, the pass list and the preemption of a job that ended as planned
  function void check_cut(int low, rtm_job job, int coarsest, int exceptions_before);
    rtm_scoreboard sb = env.sbs[low];
    bit [RTM_CMPL_W-1:0] record = last_record_on(low);
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    rtm_plan seen = sb.last_plan;
    rtm_ctx_batch batches[$];
    longint cycles = field(record, RTM_CMPL_CYCLES_LSB);
    longint preempted = field(record, RTM_CMPL_PREEMPT_CYCLES_LSB);
    longint start = event_cycle(CtxTake, low, job.tag);
    longint finish = event_cycle(CtxRecord, low, job.tag);
    longint response = last_response(low, finish);
    longint image = grad_image(job, coarsest);
    string what = $sformatf("%s, budget %0d", job.describe(), job.budget);
    bit refused, ran_grad, after_grad, copied, held;

    // Check that the job reached the case
    refused = status[RTM_CQS_DEADLINE] && status[RTM_CQS_NO_FLOW] &&
        int'(status[RTM_CQS_DL_LEVEL_LSB+:3]) == coarsest &&
        int'(status[RTM_CQS_DL_PASS_LSB+:8]) == 0 && record[RTM_CMPL_PASSES_LSB+:32] == 0;
    ran_grad = seen != null && seen.job.tag == job.tag && seen.passes.size() == 2 &&
        seen.passes[1].kind == RTM_PASS_GRAD && seen.passes[1].level == coarsest;
    after_grad = field(record, RTM_CMPL_PREEMPTS_LSB) == 1 && sb.last_spills.size() == 1 &&
        !sb.last_spills[0].kept && sb.last_spills[0].boundary == 1 &&
        sb.last_spills[0].kind == RTM_PASS_GRAD && sb.last_spills[0].level == coarsest &&
        sb.last_spills[0].next_level == coarsest;

    // Check the image of the preemption: A(l) spilled and restored whole
    // when the level is in the scratchpad, nothing otherwise
    copied = after_grad && longint'(sb.last_spills[0].bytes) == image &&
        longint'(sb.last_spills[0].written) == image &&
        sb.last_spills[0].segments == (in_spad ? 1 << (coarsest - 3) : 0);
    held = sb.cut_after_grad_jobs == exceptions_before + 1;
    if (!(refused && ran_grad && after_grad && copied && held)) begin
      rtm_report::fail($sformatf("%s: did not end as planned: DEADLINE and NO_FLOW at level %0d with no pass counted %0d (CQ_STATUS 0x%08h, CQ_PASSES 0x%08h), passes PYR and GRAD%0d %0d (%s), one preemption after GRAD %0d (CQ_PREEMPTS %0d, %0d matched), an image of %0d bytes spilled and restored %0d, held to its record by the scoreboard %0d",
                                 what, coarsest, refused, status,
                                 record[RTM_CMPL_PASSES_LSB+:32], coarsest, ran_grad,
                                 seen != null ? seen.describe() : "none", after_grad,
                                 field(record, RTM_CMPL_PREEMPTS_LSB), sb.last_spills.size(), image,
                                 copied, held));
      return;
    end
    reached++;

    // Check the batch of the other context at the port. The RESTORE of a
    // scratchpad image ends with read data after the batch, so the last
    // write response of the job comes before the batch.
    check_low_job(low, job, record, batches);
    if (batches.size() > 0) response = last_response(low, batches[0].first_take);
    rtm_report::check(batches.size() == 1 && batches[0].first_take > response,
                      $sformatf("%s: one batch of context %0d after the last write response at %0d (%0d batches%s)",
                                what, 1 - low, response, batches.size(),
                                batches.size() > 0 ? $sformatf(", first take at %0d", batches[0].first_take) : ""));
    rtm_report::note($sformatf("%s: preempted after GRAD%0d and ended without flow, CQ_CYCLES %0d, CQ_PREEMPT_CYCLES %0d, take at %0d, last write response at %0d, record at %0d",
                               what, coarsest, cycles, preempted, start, response, finish));

    // Check the sum against the bus, where it runs past the last write
    // response to the record
    rtm_report::check(start >= 0 && finish >= 0 && response >= start,
                      $sformatf("%s: take at %0d, last write response at %0d and record at %0d seen",
                                what, start, response, finish));
    rtm_report::check(cycles + preempted >= finish - start - SwitchSlack &&
                      cycles + preempted <= finish - start + SwitchSlack,
                      $sformatf("%s: CQ_CYCLES %0d plus CQ_PREEMPT_CYCLES %0d within %0d cycles of the %0d from the take to the record",
                                what, cycles, preempted, SwitchSlack, finish - start));
    rtm_report::check(cycles + preempted > response - start + SwitchSlack,
                      $sformatf("%s: CQ_CYCLES plus CQ_PREEMPT_CYCLES (%0d) past the last write response at %0d",
                                what, cycles + preempted, response - start));
    rtm_report::check(preempted > 0 && preempted <= finish - response,
                      $sformatf("%s: CQ_PREEMPT_CYCLES %0d after the last write response, within the %0d cycles before the record",
                                what, preempted, finish - response));

    // Check that the port saw the SPILL before the batch and the RESTORE
    // after it, which ends before the record
    if (in_spad && batches.size() == 1) begin
      longint spilled = rtm_copy_set::total(batches[0].spill_bursts);
      longint restored = rtm_copy_set::total(batches[0].restore_bursts);
      rtm_report::note($sformatf("%s: SPILL of %0d bytes before the batch, RESTORE of %0d bytes after it, its last read data at %0d, record at %0d",
                                 what, spilled, restored, batches[0].restore_end, finish));
      rtm_report::check(spilled == image && restored == image && batches[0].restore_end >= 0 &&
                        batches[0].restore_end < finish,
                        $sformatf("%s: SPILL wrote %0d and RESTORE read %0d bytes of A(%0d), %0d bytes, the RESTORE data ending at %0d before the record at %0d",
                                  what, spilled, restored, coarsest, image,
                                  batches[0].restore_end, finish));
    end
  endfunction

  // Push the high job once GRAD reads the coarsest level, so that the
  // preemption falls at the boundary after GRAD
  task run_shape(int low, shape_t shape);
    int high = 1 - low;
    rtm_plan plan;
    rtm_job job, other;
    int exceptions_before = env.sbs[low].cut_after_grad_jobs;

    planned++;
    phase($sformatf("context %0d low: %0d x %0d, %0d level%s, preempted after GRAD%0d", low,
                    shape.width, shape.height, shape.levels, shape.levels > 1 ? "s" : "",
                    shape.levels));
    job = cut_job($sformatf("low, context %0d, %0dx%0d", low, shape.width, shape.height), shape,
                  plan);
    if (!usable(job, plan, shape.levels)) begin
      rtm_report::fail($sformatf("%s: the job does not reach the case on this build", job.describe()));
      return;
    end
    other = preloaded_job($sformatf("high, context %0d", high), 32, 32, 1, 1);
    set_mode(mode_with_low(low));
    preempt_at(low, job, shape.levels, other);
    expect_on(high, other, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    check_cut(low, job, shape.levels, exceptions_before);
  endtask

  virtual task run();
    shape_t shapes[2] = '{'{101, 75, 1}, '{194, 40, 2}};
    steady_memory();
    start_watching();
    for (int c = 0; c < 2; c++) env.sbs[c].memory_nominal = 1;

    // Level 1 of 51 x 38 and level 2 of 49 x 10, both striped on a 40-pixel
    // chain, or in the scratchpad level 3 of 42 x 12 and level 4 of 63 x 7
    if (in_spad) shapes = '{'{330, 96, 3}, '{1000, 100, 4}};
    run_shape(0, shapes[0]);
    run_shape(1, shapes[1]);
    set_mode(RTM_SCHED_EQUAL);
    rtm_report::check(reached == planned,
                      $sformatf("test sensitive: %0d of %0d jobs preempted after GRAD and ended without flow",
                                reached, planned));
  endtask
endclass
