// High context halted or without completion room while a low job runs (design review R17)

class rtm_test_ctx_high_halted extends rtm_test_ctx_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "ctx_high_halted";
  endfunction

  task wait_count(int ctx, int lsb, int count, int unsigned timeout, string what);
    bit [31:0] status;
    longint deadline = cycle() + timeout;
    do begin
      env.wait_cycles(32);
      status_on(ctx, status);
    end while (int'(status[lsb+:4]) < count && cycle() < deadline);
    rtm_report::check(int'(status[lsb+:4]) >= count,
                      $sformatf("%s: context %0d reaches %0d (STATUS 0x%08h)", what, ctx, count,
                                status));
  endtask

  // Context 1 is high and fails on a DECERR with two jobs queued behind
  task halted_by_error();
    rtm_job low, failing;
    rtm_job queued[2];
    rtm_ctx_batch batches[$];
    bit [31:0] status;
    longint failed_at;
    int skip = $urandom_range(0, 8);

    phase("context 1 high, its job fails on a DECERR while context 0's job is preempted");
    set_mode(RTM_SCHED_CTX1_HIGH);
    low = low_job("low, context 0");
    image_job[0] = low;
    failing = preloaded_job("high, DECERR on RD0", 64, 48, 1, 2);
    foreach (queued[i]) queued[i] = quick_job($sformatf("high, queued %0d behind the error", i));
    program_on(1, failing);
    submit_on(0, low);
    wait_solve0(0, low, 4, 60000);
    env.mem.arm_error((1 << RTM_AXI_ID_CTX_BIT) | RTM_CH_RD0, skip, 2'b11);
    push_on(1, failing);
    foreach (queued[i]) submit_on(1, queued[i]);

    expect_on(1, failing, RTM_OUT_ERROR, RTM_ERR_AXI_READ, job_timeout);
    failed_at = event_cycle(CtxRecord, 1, failing.tag);
    rtm_report::check(env.mem.err_fired, $sformatf("DECERR given on RD0 of context 1 after %0d bursts", skip));
    status_on(1, status);
    rtm_report::check(status[RTM_STATUS_HALTED] && !status[RTM_STATUS_BUSY] &&
                      status[RTM_STATUS_DQ_COUNT_LSB+:4] == 2,
                      $sformatf("context 1 halted with its two jobs queued (STATUS 0x%08h)", status));
    env.apb.read_check(page(1, RTM_REG_ERR_STATUS),
                       (32'd1 << RTM_ERR_VALID_BIT) | (32'(RTM_CH_RD0) << RTM_ERR_CHANNEL_LSB) |
                           (32'd3 << RTM_ERR_RESP_LSB) | 32'(RTM_ERR_AXI_READ),
                       "context 1 ERR_STATUS", 32'h8000_3FFF);
    env.apb.read_check(page(1, RTM_REG_ERR_ADDR), env.mem.err_fired_addr, "context 1 ERR_ADDR");
    env.apb.read_check(page(1, RTM_REG_IRQ_RAW), 32'd1 << RTM_IRQ_ERROR, "context 1 IRQ_RAW.ERROR",
                       32'd1 << RTM_IRQ_ERROR);
    env.apb.read_check(page(0, RTM_REG_ERR_STATUS), 0, "context 0 ERR_STATUS untouched");
    status_on(0, status);
    rtm_report::check(!status[RTM_STATUS_HALTED],
                      $sformatf("context 0 not halted (STATUS 0x%08h)", status));
    rtm_report::check(env.sys.irq[1] === 1'b1, "irq of context 1 raised by the error");

    phase("the low job completes while context 1 stays halted");
    expect_on(0, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    check_low_job(0, low, last_record_on(0), batches);
    rtm_report::check_eq(field(last_record_on(0), RTM_CMPL_PREEMPTS_LSB), 1,
                         "low job preempted once, by the failing job only");
    rtm_report::check_eq(requests_after(1, failed_at + 1), 0,
                         "no request of context 1 after its error record");
    status_on(1, status);
    rtm_report::check(status[RTM_STATUS_HALTED] && status[RTM_STATUS_DQ_COUNT_LSB+:4] == 2,
                      $sformatf("context 1 still halted with two jobs (STATUS 0x%08h)", status));

    phase("clear the error of context 1, its queued jobs run");
    write_on(1, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    write_on(1, RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
    foreach (queued[i]) expect_on(1, queued[i], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    write_on(0, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
  endtask

  // Context 0 is high with its completion queue full and two jobs queued
  task full_completion_queue();
    rtm_job fillers[$];
    rtm_job blocked[2];
    rtm_job low, late;
    rtm_ctx_batch batches[$];
    bit [31:0] status;
    bit [31:0] gstatus_word;
    bit [RTM_CMPL_W-1:0] record;
    longint from, limit;

    phase("context 0 high, fill its completion queue and leave two jobs queued");
    set_mode(RTM_SCHED_CTX0_HIGH);
    for (int i = 0; i < RTM_CQ_DEPTH; i++) begin
      fillers.push_back(quick_job($sformatf("high, filler %0d", i)));
      submit_on(0, fillers[i]);
    end
    wait_count(0, RTM_STATUS_CQ_COUNT_LSB, RTM_CQ_DEPTH, 100000, "completion queue full");
    foreach (blocked[i]) begin
      blocked[i] = quick_job($sformatf("high, blocked %0d", i));
      submit_on(0, blocked[i]);
    end
    env.wait_cycles(500);
    status_on(0, status);
    rtm_report::check(!status[RTM_STATUS_BUSY] && status[RTM_STATUS_DQ_COUNT_LSB+:4] == 2 &&
                      status[RTM_STATUS_CQ_COUNT_LSB+:4] == RTM_CQ_DEPTH,
                      $sformatf("no job of context 0 taken with its completion queue full (STATUS 0x%08h)",
                                status));

    phase("a low job of context 1 runs to its end without a preemption");
    low = low_job("low, context 1, high queue full");
    image_job[1] = low;
    submit_on(1, low);
    wait_solve0(1, low, 4, 60000);
    gstatus(gstatus_word);
    rtm_report::check(gstatus_word[RTM_GSTATUS_RUNNING] && gstatus_word[RTM_GSTATUS_RUN_CTX] &&
                      gstatus_word[RTM_GSTATUS_MODE_LSB+:2] == RTM_SCHED_CTX0_HIGH &&
                      gstatus_word[RTM_GSTATUS_PREEMPTED_LSB+:2] == 0,
                      $sformatf("GSTATUS: context 1 runs in mode 1, nothing preempted (0x%08h)", gstatus_word));
    expect_on(1, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    record = last_record_on(1);
    check_low_job(1, low, record, batches);
    rtm_report::check(field(record, RTM_CMPL_PREEMPTS_LSB) == 0 &&
                      field(record, RTM_CMPL_PREEMPT_CYCLES_LSB) == 0,
                      $sformatf("%s: CQ_PREEMPTS %0d and CQ_PREEMPT_CYCLES %0d are zero", low.describe(),
                                field(record, RTM_CMPL_PREEMPTS_LSB),
                                field(record, RTM_CMPL_PREEMPT_CYCLES_LSB)));
    from = event_cycle(CtxTake, 1, low.tag);
    limit = event_cycle(CtxRecord, 1, low.tag);
    rtm_report::check_eq(requests_after(0, from, limit), 0, "no request of context 0 during the low job");
    status_on(0, status);
    rtm_report::check(status[RTM_STATUS_DQ_COUNT_LSB+:4] == 2 &&
                      status[RTM_STATUS_CQ_COUNT_LSB+:4] == RTM_CQ_DEPTH,
                      $sformatf("context 0 still holds its two jobs (STATUS 0x%08h)", status));

    phase("one record popped mid-job: context 0 runs one job, then gives the engine back");
    late = low_job("low, context 1, room for one high job");
    image_job[1] = late;
    submit_on(1, late);
    wait_solve0(1, late, 3, 60000);
    pop_on(0, record);
    expect_on(1, late, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    record = last_record_on(1);
    check_low_job(1, late, record, batches);
    rtm_report::check(batches.size() == 1 && batches[0].jobs == 1,
                      $sformatf("%s: one preemption of one job (%0d preemptions)", late.describe(),
                                batches.size()));
    status_on(0, status);
    rtm_report::check(status[RTM_STATUS_DQ_COUNT_LSB+:4] == 1 &&
                      status[RTM_STATUS_CQ_COUNT_LSB+:4] == RTM_CQ_DEPTH,
                      $sformatf("context 0 queue full again with one job left (STATUS 0x%08h)", status));

    phase("pop every record of context 0, its last job runs");
    for (int i = 0; i < RTM_CQ_DEPTH; i++) pop_on(0, record);
    expect_on(0, blocked[1], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
  endtask

  virtual task run();
    busy_memory();
    start_watching();
    for (int c = 0; c < 2; c++) write_on(c, RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);
    halted_by_error();
    full_completion_queue();
  endtask
endclass
