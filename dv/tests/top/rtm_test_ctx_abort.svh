// Aborts of one context beside the other's job (design review R16 and R20)

class rtm_test_ctx_abort extends rtm_test_ctx_base;
  // Abort of the high context during SPILLs alone, or the other aborts
  bit in_spill;

  function new(rtm_env test_env, bit spill_case);
    super.new(test_env);
    in_spill = spill_case;
    name = in_spill ? "ctx_abort_spill" : "ctx_abort";
  endfunction

  // The high context runs and is aborted while the low job waits preempted
  task abort_running();
    rtm_job low, high, dropped;
    rtm_ctx_batch batches[$];
    bit [31:0] gstatus_word;

    phase("abort of the running context 1 while context 0's job is preempted");
    set_mode(RTM_SCHED_CTX1_HIGH);
    low = low_job("low, context 0");
    high = high_job("high, aborted while running");
    dropped = quick_job("high, dropped by the abort");
    preempt_at(0, low, 4, high);
    submit_on(1, dropped);
    while (event_cycle(CtxTake, 1, high.tag) < 0) env.wait_cycles(8);
    wait_reads_in_flight($urandom_range(200, 2000), 20000, "high job running");
    gstatus(gstatus_word);
    rtm_report::check(gstatus_word[RTM_GSTATUS_RUNNING] && gstatus_word[RTM_GSTATUS_RUN_CTX] &&
                      gstatus_word[RTM_GSTATUS_PREEMPTED_LSB+:2] == 2'b01 &&
                      gstatus_word[RTM_GSTATUS_SAVED_LSB+:2] == 2'b01 && !gstatus_word[RTM_GSTATUS_DRAINED],
                      $sformatf("GSTATUS: context 1 runs, context 0 preempted and saved (0x%08h)",
                                gstatus_word));
    env.abort(1);
    wait_quiet(1, 40000, "after the abort of context 1");
    expect_on(1, high, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    env.apb.read_check(page(1, RTM_REG_IRQ_RAW), 32'd1 << RTM_IRQ_ABORTED,
                       "context 1 IRQ_RAW.ABORTED", 32'd1 << RTM_IRQ_ABORTED);
    rtm_report::check(env.sys.irq[1] === 1'b1, "irq of context 1 raised by its abort");

    phase("the low job of context 0 resumes and completes");
    expect_on(0, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    check_low_job(0, low, last_record_on(0), batches);
    rtm_report::check_eq(field(last_record_on(0), RTM_CMPL_PREEMPTS_LSB), 1,
                         "low job preempted once");
    rtm_report::check(event_cycle(CtxTake, 1, dropped.tag) < 0, "the dropped job of context 1 never taken");
    env.apb.read_check(page(1, RTM_REG_CQ_TAG), 0, "no record of the dropped job");
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
  endtask

  // The low job is aborted while it waits preempted
  task abort_preempted();
    rtm_job low, high, dropped, after;
    bit [31:0] gstatus_word;
    bit [31:0] status;
    longint aborted_at, record_at, high_end;

    phase("abort of context 1 while its job is preempted by context 0");
    set_mode(RTM_SCHED_CTX0_HIGH);
    low = low_job("low, aborted while preempted");
    high = high_job("high, context 0");
    dropped = quick_job("low, dropped by the abort");
    preempt_at(1, low, 4, high);
    wait_gstatus((32'd1 << RTM_GSTATUS_RUNNING) | (32'd1 << RTM_GSTATUS_RUN_CTX) |
                 (32'd2 << RTM_GSTATUS_PREEMPTED_LSB) | (32'd2 << RTM_GSTATUS_SAVED_LSB),
                 (32'd1 << RTM_GSTATUS_RUNNING) | (32'd2 << RTM_GSTATUS_PREEMPTED_LSB) |
                     (32'd2 << RTM_GSTATUS_SAVED_LSB),
                 40000, "context 1 preempted with its image saved", gstatus_word);
    submit_on(1, dropped);
    env.wait_cycles($urandom_range(0, 400));
    rtm_report::check(event_cycle(CtxRecord, 0, high.tag) < 0, "abort lands while the high job runs");
    aborted_at = cycle();
    env.abort(1);
    wait_quiet(1, 2000, "after the abort of the preempted context");
    expect_on(1, low, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    record_at = event_cycle(CtxRecord, 1, low.tag);
    rtm_report::check(record_at >= aborted_at && record_at - aborted_at <= 256,
                      $sformatf("aborted record of the preempted job %0d cycles after the abort write",
                                record_at - aborted_at));
    status_on(1, status);
    rtm_report::check(!status[RTM_STATUS_PREEMPTED],
                      $sformatf("context 1 STATUS.PREEMPTED clear (0x%08h)", status));
    gstatus(gstatus_word);
    rtm_report::check(gstatus_word[RTM_GSTATUS_PREEMPTED_LSB+:2] == 0 && gstatus_word[RTM_GSTATUS_SAVED_LSB+:2] == 0 &&
                      gstatus_word[RTM_GSTATUS_RUNNING] && !gstatus_word[RTM_GSTATUS_RUN_CTX],
                      $sformatf("GSTATUS: image dropped, context 0 still runs (0x%08h)", gstatus_word));
    env.apb.read_check(page(1, RTM_REG_IRQ_RAW), 32'd1 << RTM_IRQ_ABORTED,
                       "context 1 IRQ_RAW.ABORTED", 32'd1 << RTM_IRQ_ABORTED);
    rtm_report::check(env.sys.irq === 2'b10, "irq of context 1 alone raised by its abort");

    phase("the high job completes undisturbed, and context 1 stays silent");
    expect_on(0, high, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    high_end = event_cycle(CtxRecord, 0, high.tag);
    rtm_report::check_eq(requests_after(1, aborted_at, high_end), 0,
                         "no request of context 1 from its abort to the high job's end");
    rtm_report::check_eq(field(last_record_on(0), RTM_CMPL_PREEMPTS_LSB), 0, "high job never preempted");
    rtm_report::check(event_cycle(CtxTake, 1, dropped.tag) < 0, "the dropped job of context 1 never taken");
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);

    phase("a new job of context 1 runs from the start");
    after = low_job("low, after the abort");
    image_job[1] = after;
    submit_on(1, after);
    expect_on(1, after, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
  endtask

  // The high context is aborted at a random point of the SPILL that its push started
  task abort_high_in_spill(int low);
    int high = 1 - low;
    rtm_job job, spill_high;
    rtm_ctx_batch batches[$];
    int written[int];
    int read[int];
    int expected[int];
    longint spill_at, restore_at, abort_at;
    int delay;

    phase($sformatf("context %0d low: abort of context %0d during the SPILL after SOLVE0 at level 3",
                    low, high));
    set_mode(mode_with_low(low));
    job = low_job($sformatf("low, context %0d, SPILL under an abort", low));
    spill_high = quick_job("high, aborted during the SPILL");
    preempt_at(low, job, 3, spill_high);
    spill_at = cycle();
    wait_copy(low, 1, spill_at, 40000, "SPILL after SOLVE0 at level 3");
    delay = $urandom_range(0, segment_beats(job, 6) + segment_beats(job, 9));
    env.wait_cycles(delay);
    abort_at = cycle();
    env.abort(high);
    rtm_report::note($sformatf("%s: abort of context %0d %0d cycles into the SPILL", name, high, delay));
    wait_quiet(high, 40000, "after the abort during the SPILL");
    if (event_cycle(CtxTake, high, spill_high.tag) >= 0)
      expect_on(high, spill_high, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    else
      rtm_report::check_eq(requests_after(high, abort_at), 0,
                           "no request of the aborted context, whose job never started");

    phase($sformatf("context %0d low: the whole image comes back and the job completes", low));
    wait_copy(low, 0, spill_at, 40000, "RESTORE after the SPILL");
    restore_at = first_copy(low, 0, spill_at);
    expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    copies(low, 1, spill_at, restore_at, written);
    copies(low, 0, restore_at, event_cycle(CtxRecord, low, job.tag), read);
    expected[6] = segment_beats(job, 6);
    expected[9] = segment_beats(job, 9);
    rtm_report::check(same_image(written, expected),
                      $sformatf("SPILL finished in spite of the abort: %s, expected %s",
                                image_text(written), image_text(expected)));
    rtm_report::check(same_image(read, expected),
                      $sformatf("RESTORE reads the whole image back: %s", image_text(read)));
    check_low_job(low, job, last_record_on(low), batches);
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
  endtask

  // The high context gets a push and an abort at a random point of a RESTORE
  task abort_high_in_restore(int low);
    int high = 1 - low;
    rtm_job job, earlier, dropped;
    rtm_ctx_batch batches[$];
    int read[int];
    int expected[int];
    longint back_at, abort_at;
    int delay;

    phase($sformatf("context %0d low: push and abort of context %0d during the RESTORE after SOLVE0 at level 3",
                    low, high));
    set_mode(mode_with_low(low));
    job = low_job($sformatf("low, context %0d, RESTORE under an abort", low));
    earlier = quick_job("high, before the RESTORE");
    dropped = quick_job("high, pushed and aborted during the RESTORE");
    preempt_at(low, job, 3, earlier);
    program_on(high, dropped);
    while (event_cycle(CtxRecord, high, earlier.tag) < 0) env.wait_cycles(4);
    back_at = event_cycle(CtxRecord, high, earlier.tag);
    wait_copy(low, 0, back_at, 40000, "RESTORE after the preemption");
    delay = $urandom_range(0, (segment_beats(job, 6) + segment_beats(job, 9)) / 2);
    env.wait_cycles(delay);
    push_on(high, dropped);
    env.wait_cycles($urandom_range(0, 8));
    abort_at = cycle();
    env.abort(high);
    rtm_report::note($sformatf("%s: push and abort of context %0d %0d cycles into the RESTORE", name,
                               high, delay));
    wait_quiet(high, 40000, "after the abort during the RESTORE");
    expect_on(high, earlier, RTM_OUT_DONE, RTM_ERR_NONE, 1000);

    phase($sformatf("context %0d low: the job completes with the model's flow", low));
    expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    rtm_report::check(event_cycle(CtxTake, high, dropped.tag) < 0 &&
                      requests_after(high, abort_at) == 0,
                      "the job pushed during the RESTORE never taken");
    copies(low, 0, back_at, event_cycle(CtxRecord, low, job.tag), read);
    expected[6] = segment_beats(job, 6);
    expected[9] = segment_beats(job, 9);
    rtm_report::check(same_image(read, expected),
                      $sformatf("RESTORE reads A(3) and B(4) whole: %s", image_text(read)));
    check_low_job(low, job, last_record_on(low), batches);
    rtm_report::check_eq(batches.size(), 1, "one preemption of the low job");
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
  endtask

  virtual task run();
    busy_memory();
    start_watching();
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);
    if (in_spill) begin
      abort_high_in_spill(0);
      abort_high_in_spill(1);
    end else begin
      abort_running();
      abort_preempted();
      abort_high_in_restore(0);
      abort_high_in_restore(1);
    end
  endtask
endclass
