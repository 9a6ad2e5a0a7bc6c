// Batch of the high context after its abort

class rtm_test_ctx_abort_batch extends rtm_test_ctx_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "ctx_abort_batch";
  endfunction

  // First request of a context after a cycle, optionally outside the image only
  function longint request_after(int ctx, longint from, bit outside_image, output string what);
    what = "none";
    foreach (events[i]) begin
      ctx_event_t e = events[i];
      if (e.cycle <= from || e.ctx != ctx || !(e.kind inside {CtxRead, CtxWrite})) continue;
      if (outside_image && e.segment >= 0) continue;
      what = $sformatf("%s of context %0d at cycle %0d, channel %0d, address 0x%08h%s",
                       e.kind == CtxRead ? "AR" : "AW", ctx, e.cycle, e.channel, e.addr,
                       e.segment >= 0 ? $sformatf(" in %s", segment_name(e.segment)) : "");
      return e.cycle;
    end
    return -1;
  endfunction

  // The first take or request of either context after a cycle, in words
  function string first_event_after(longint from);
    foreach (events[i]) begin
      ctx_event_t e = events[i];
      if (e.cycle <= from) continue;
      if (e.kind == CtxTake)
        return $sformatf("take of tag 0x%0h on context %0d at cycle %0d", e.tag, e.ctx, e.cycle);
      if (e.kind inside {CtxRead, CtxWrite})
        return $sformatf("%s of context %0d at cycle %0d%s", e.kind == CtxRead ? "AR" : "AW", e.ctx,
                         e.cycle, e.segment >= 0 ? $sformatf(" in %s", segment_name(e.segment)) : "");
    end
    return "nothing";
  endfunction

  // A low job preempted after SOLVE0 at level 2 with `queued` jobs of the high
  // context in its batch. The first batch job is aborted and a new job is
  // pushed at once, which must wait until the low job has run a pass.
  task run_case(int low, int queued);
    int high = 1 - low;
    rtm_job job, model, late;
    rtm_job batch[$];
    rtm_ctx_batch batches[$];
    bit [RTM_CMPL_W-1:0] low_record;
    longint first_take, abort_at, late_push, aborted_at, late_take, restore_at, pass_at, high_at;
    string restore_what, pass_what, high_what;

    phase($sformatf("context %0d low, %0d jobs of context %0d queued, abort of the first batch job",
                    low, queued, high));
    set_mode(mode_with_low(low));
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    job = low_job($sformatf("low, context %0d, batch aborted", low));
    model = high_job("high, batch job");
    image_job[low] = job;
    program_on(high, model);
    submit_on(low, job);

    // Queue the batch during SOLVE0 at level 2
    wait_solve0(low, job, 2, 200000);
    for (int i = 0; i < queued; i++) begin
      batch.push_back(retag(model, $sformatf("high, batch job %0d", i + 1)));
      repush_on(high, batch[i]);
    end
    while (event_cycle(CtxTake, high, batch[0].tag) < 0 &&
           event_cycle(CtxRecord, low, job.tag) < 0)
      env.wait_cycles(4);
    first_take = event_cycle(CtxTake, high, batch[0].tag);
    rtm_report::check(first_take >= 0 && push_cycles[high][push_cycles[high].size()-1] < first_take,
                      $sformatf("%0d jobs of context %0d queued before its take at cycle %0d", queued,
                                high, first_take));
    if (first_take < 0) return;

    // Abort the first batch job while it runs, then push at once
    wait_reads_in_flight($urandom_range(100, 1200), 20000, "first batch job running");
    rtm_report::check(event_cycle(CtxRecord, high, batch[0].tag) < 0,
                      "the abort lands while the first batch job runs");
    abort_at = cycle();
    env.abort(high);
    late = retag(model, "high, pushed just after the abort");
    repush_on(high, late);
    late_push = cycle();
    rtm_report::note($sformatf("%s: abort of context %0d %0d cycles after the take of the first batch job, push %0d cycles after the abort",
                               name, high, abort_at - first_take, late_push - abort_at));

    // Records and interrupts
    expect_on(high, batch[0], RTM_OUT_ABORTED, RTM_ERR_NONE, 40000);
    env.apb.read_check(page(high, RTM_REG_IRQ_RAW), 32'd1 << RTM_IRQ_ABORTED,
                       $sformatf("context %0d IRQ_RAW.ABORTED", high), 32'd1 << RTM_IRQ_ABORTED);
    rtm_report::check(env.sys.irq[high] === 1'b1, $sformatf("irq of context %0d raised by its abort", high));
    write_on(high, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    expect_on(high, late, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    low_record = last_record_on(low);
    for (int c = 0; c < 2; c++)
      env.apb.read_check(page(c, RTM_REG_IRQ_RAW), 32'd1 << RTM_IRQ_DONE,
                         $sformatf("context %0d IRQ_RAW.DONE", c), 32'd1 << RTM_IRQ_DONE);
    for (int i = 1; i < queued; i++)
      rtm_report::check(event_cycle(CtxTake, high, batch[i].tag) < 0 &&
                        event_cycle(CtxRecord, high, batch[i].tag) < 0,
                        $sformatf("%s dropped by the abort, never taken and no record", batch[i].describe()));

    // Order at the port after the aborted record
    aborted_at = event_cycle(CtxRecord, high, batch[0].tag);
    late_take = event_cycle(CtxTake, high, late.tag);
    restore_at = request_after(low, aborted_at, 0, restore_what);
    pass_at = restore_at >= 0 ? request_after(low, restore_at, 1, pass_what) : -1;
    high_at = request_after(high, aborted_at, 0, high_what);
    rtm_report::note($sformatf("%s: aborted record at %0d, then %s; first low request %s; first low pass request %s; take of the new job at %0d; first request of context %0d %s",
                               name, aborted_at, first_event_after(aborted_at), restore_what,
                               pass_what, late_take, high, high_what));
    rtm_report::check(restore_at >= 0 && late_take > restore_at,
                      $sformatf("the low job resumes first after the aborted record at %0d: first event %s, take of the new job at %0d",
                                aborted_at, first_event_after(aborted_at), late_take));
    rtm_report::check(pass_at >= 0 && late_take > pass_at && high_at > pass_at,
                      $sformatf("the low job runs a pass (%s) before the new job of context %0d is taken at %0d and requests (%s)",
                                pass_what, high, late_take, high_what));

    // Preemptions of the low job: the batch, then the new job after its pass
    check_low_job(low, job, low_record, batches);
    rtm_report::check(batches.size() == 2 && field(low_record, RTM_CMPL_PREEMPTS_LSB) == 2,
                      $sformatf("the new job runs in a second preemption of the low job: %0d batches at the port, CQ_PREEMPTS %0d",
                                batches.size(), field(low_record, RTM_CMPL_PREEMPTS_LSB)));
    wait_quiet(high, 20000, "after the case");
    wait_quiet(low, 20000, "after the case");
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
  endtask

  virtual task run();
    busy_memory();
    start_watching();
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);
    run_case(0, 3);
    run_case(1, 2);
  endtask
endclass
