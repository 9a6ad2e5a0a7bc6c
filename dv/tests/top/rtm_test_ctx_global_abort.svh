// Global abort, global drained and resets beside the other context (design review R16)

class rtm_test_ctx_global_abort extends rtm_test_ctx_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "ctx_global_abort";
  endfunction

  // Read GSTATUS, and check DRAINED against the memory and the jobs in progress
  task checked_gstatus(string what, output bit [31:0] gstatus_word, output int outstanding);
    gstatus(gstatus_word);
    outstanding = env.mem.outstanding();
    if (gstatus_word[RTM_GSTATUS_DRAINED])
      rtm_report::check(outstanding == 0 && open_jobs[0] == 0 && open_jobs[1] == 0,
                        $sformatf("%s: GSTATUS.DRAINED with %0d bursts outstanding and %0d, %0d jobs in progress",
                                  what, outstanding, open_jobs[0], open_jobs[1]));
  endtask

  task global_abort_and_drain(string what);
    bit [31:0] gstatus_word;
    int outstanding;
    int reads = 0;
    longint deadline;
    env.global_abort();
    deadline = cycle() + 40000;
    do begin
      checked_gstatus(what, gstatus_word, outstanding);
      reads++;
    end while (!gstatus_word[RTM_GSTATUS_DRAINED] && cycle() < deadline);
    rtm_report::check(gstatus_word[RTM_GSTATUS_DRAINED] && !gstatus_word[RTM_GSTATUS_RUNNING] &&
                      gstatus_word[RTM_GSTATUS_PREEMPTED_LSB+:2] == 0 && gstatus_word[RTM_GSTATUS_SAVED_LSB+:2] == 0,
                      $sformatf("%s: GSTATUS 0x%08h after %0d reads, drained with nothing preempted or saved",
                                what, gstatus_word, reads));
  endtask

  task registers();
    bit [31:0] gstatus_word;
    longint deadline;

    phase("global registers read the same from both pages");
    env.apb.read_check(RTM_REG_SCHED, 0, "SCHED after reset");
    env.apb.read_check(RTM_REG_GSTATUS, 32'd1 << RTM_GSTATUS_DRAINED, "GSTATUS idle after reset");
    env.apb.read_check(page(1, RTM_REG_GSTATUS), 32'd1 << RTM_GSTATUS_DRAINED,
                       "GSTATUS idle, page 1");
    env.apb.read_check(RTM_REG_GCMD, 0, "GCMD reads 0");
    env.apb.read_check(page(1, RTM_REG_GCMD), 0, "GCMD reads 0, page 1");
    env.apb.write(page(1, RTM_REG_SCHED), {30'd0, RTM_SCHED_CTX1_HIGH});
    env.apb.read_check(RTM_REG_SCHED, {30'd0, RTM_SCHED_CTX1_HIGH}, "SCHED written from page 1");
    env.apb.write(RTM_REG_SCHED, 32'd3, 4'hF, 1'b1);
    env.apb.read_check(page(1, RTM_REG_SCHED), {30'd0, RTM_SCHED_CTX1_HIGH},
                       "SCHED unchanged by the refused mode 3");
    deadline = cycle() + 64;
    do gstatus(gstatus_word); while (gstatus_word[RTM_GSTATUS_MODE_LSB+:2] != RTM_SCHED_CTX1_HIGH && cycle() < deadline);
    rtm_report::check_eq(gstatus_word[RTM_GSTATUS_MODE_LSB+:2], RTM_SCHED_CTX1_HIGH,
                         "GSTATUS.MODE takes the mode while idle");
  endtask

  // Both contexts have a job and a queued job when the global abort comes
  task abort_both();
    rtm_job low, high, low_queued, high_queued;
    bit [31:0] gstatus_word;
    bit [31:0] status;
    int outstanding;

    phase("global abort with a preempted job, a running job and both queues busy");
    set_mode(RTM_SCHED_CTX1_HIGH);
    low = low_job("low, context 0, globally aborted");
    high = high_job("high, context 1, globally aborted");
    low_queued = quick_job("low, queued, dropped");
    high_queued = quick_job("high, queued, dropped");
    preempt_at(0, low, 4, high);
    submit_on(0, low_queued);
    submit_on(1, high_queued);
    while (event_cycle(CtxTake, 1, high.tag) < 0) env.wait_cycles(8);
    wait_reads_in_flight($urandom_range(200, 2000), 20000, "high job running");
    checked_gstatus("before the global abort", gstatus_word, outstanding);
    rtm_report::check(!gstatus_word[RTM_GSTATUS_DRAINED] && gstatus_word[RTM_GSTATUS_RUNNING] &&
                      gstatus_word[RTM_GSTATUS_RUN_CTX] && gstatus_word[RTM_GSTATUS_PREEMPTED_LSB+:2] == 2'b01 &&
                      gstatus_word[RTM_GSTATUS_SAVED_LSB+:2] == 2'b01,
                      $sformatf("GSTATUS before the abort: context 1 runs, context 0 saved (0x%08h)",
                                gstatus_word));
    global_abort_and_drain("global abort");
    expect_on(0, low, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    expect_on(1, high, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    for (int c = 0; c < 2; c++) begin
      status_on(c, status);
      rtm_report::check(!status[RTM_STATUS_BUSY] && status[RTM_STATUS_DRAINED] &&
                        !status[RTM_STATUS_PREEMPTED] && status[RTM_STATUS_DQ_COUNT_LSB+:4] == 0 &&
                        status[RTM_STATUS_CQ_COUNT_LSB+:4] == 0,
                        $sformatf("context %0d idle with empty queues (STATUS 0x%08h)", c, status));
      env.apb.read_check(page(c, RTM_REG_IRQ_RAW), 32'd1 << RTM_IRQ_ABORTED,
                         $sformatf("context %0d IRQ_RAW.ABORTED", c), 32'd1 << RTM_IRQ_ABORTED);
    end
    rtm_report::check(env.sys.irq === 2'b11, "both interrupts raised by the global abort");
    rtm_report::check(event_cycle(CtxTake, 0, low_queued.tag) < 0 &&
                      event_cycle(CtxTake, 1, high_queued.tag) < 0, "queued jobs dropped");
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
  endtask

  // Context 0's driver aborts its preempted job while context 1 has bursts
  // outstanding, then the block is reset with the memory in mid-traffic
  task abort_one_then_reset();
    rtm_job low, high, cut, waiting, after[2];
    bit [31:0] gstatus_word;
    bit [31:0] status;
    int outstanding;
    longint deadline;

    phase("abort of context 0 while context 1 runs a level-1 pass");
    set_mode(RTM_SCHED_CTX1_HIGH);
    low = low_job("low, context 0, aborted alone");
    high = high_job("high, context 1, runs on");
    preempt_at(0, low, 4, high);
    wait_solve0(1, high, 1, 40000);
    wait_reads_in_flight($urandom_range(50, 600), 20000, "level-1 pass of context 1");
    env.abort(0);
    deadline = cycle() + 2000;
    do status_on(0, status);
    while (!(status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY]) && cycle() < deadline);
    checked_gstatus("context 0 aborted, context 1 running", gstatus_word, outstanding);
    rtm_report::check(status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY],
                      $sformatf("context 0 drained and idle soon after its abort (STATUS 0x%08h)",
                                status));
    rtm_report::check(!gstatus_word[RTM_GSTATUS_DRAINED] && gstatus_word[RTM_GSTATUS_RUNNING] &&
                      gstatus_word[RTM_GSTATUS_RUN_CTX],
                      $sformatf("GSTATUS not drained while context 1 runs, %0d bursts outstanding (0x%08h)",
                                outstanding, gstatus_word));
    expect_on(0, low, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);

    phase("the job of context 1 completes");
    expect_on(1, high, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    rtm_report::check_eq(field(last_record_on(1), RTM_CMPL_PREEMPTS_LSB), 0,
                         "high job never preempted");

    phase("reset of the block and the memory in mid-traffic of context 1");
    set_mode(RTM_SCHED_EQUAL);
    cut = high_job("context 1, cut by the reset");
    waiting = quick_job("context 0, queued at the reset");
    submit_on(1, cut);
    submit_on(0, waiting);
    wait_solve0(1, cut, 1, 40000);
    wait_reads_in_flight($urandom_range(50, 600), 20000, "before the reset");
    env.reset_block(6);
    first_cycle_read(RTM_REG_GSTATUS, 32'd1 << RTM_GSTATUS_DRAINED, "GSTATUS after the reset");
    for (int c = 0; c < 2; c++) begin
      env.apb.read_check(page(c, RTM_REG_STATUS), 32'd1 << RTM_STATUS_DRAINED,
                         $sformatf("context %0d STATUS after the reset", c));
      env.apb.read_check(page(c, RTM_REG_CQ_TAG), 0,
                         $sformatf("context %0d has no record after the reset", c));
    end
    env.apb.read_check(RTM_REG_SCHED, 0, "SCHED after the reset");
    pushes = takes;

    phase("both contexts run a job after the reset");
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);
    after[0] = quick_job("context 0, after the reset");
    after[1] = high_job("context 1, after the reset");
    submit_on(1, after[1]);
    submit_on(0, after[0]);
    expect_on(1, after[1], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(0, after[0], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
  endtask

  // The recovery of a block-wide driver: global abort, drained, then a reset of the block alone
  task abort_all_then_lone_reset();
    rtm_job low, high, after[2];
    bit [31:0] sticky;

    phase("global abort, drained, then a reset of the block alone");
    set_mode(RTM_SCHED_CTX0_HIGH);
    low = low_job("low, context 1, before the lone reset");
    high = high_job("high, context 0, before the lone reset");
    preempt_at(1, low, 3, high);
    while (event_cycle(CtxTake, 0, high.tag) < 0) env.wait_cycles(8);
    wait_reads_in_flight($urandom_range(100, 1500), 20000, "high job running");
    global_abort_and_drain("global abort before the lone reset");
    expect_on(1, low, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    expect_on(0, high, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    env.reset_block(4, 0);
    first_cycle_read(RTM_REG_GSTATUS, 32'd1 << RTM_GSTATUS_DRAINED, "GSTATUS after the lone reset");
    rtm_report::check(env.mem.outstanding() == 0, "memory kept nothing outstanding over the reset");
    env.wait_cycles(200);
    for (int c = 0; c < 2; c++) begin
      read_on(c, RTM_REG_STICKY, sticky);
      rtm_report::check(sticky == 0, $sformatf("context %0d: no stray response after the lone reset (STICKY 0x%08h)",
                                               c, sticky));
    end
    pushes = takes;

    phase("both contexts run a job after the lone reset");
    after[0] = high_job("context 0, after the lone reset");
    after[1] = quick_job("context 1, after the lone reset");
    submit_on(0, after[0]);
    submit_on(1, after[1]);
    expect_on(0, after[0], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(1, after[1], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
  endtask

  virtual task run();
    busy_memory();
    start_watching();
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);
    registers();
    abort_both();
    abort_one_then_reset();
    abort_all_then_lone_reset();
  endtask
endclass
