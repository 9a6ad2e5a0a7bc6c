// Descriptor and completion queues, overflow and interrupts

class rtm_test_queue extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "queue";
  endfunction

  task check_irq(bit [4:0] raw, string what);
    bit [31:0] enable;
    env.apb.read(RTM_REG_IRQ_EN, enable);
    env.apb.read_check(RTM_REG_IRQ_RAW, {27'd0, raw}, {what, ": IRQ_RAW"});
    env.apb.read_check(RTM_REG_IRQ_STATUS, {27'd0, raw} & enable, {what, ": IRQ_STATUS"});
    rtm_report::check(env.sys.irq === {1'b0, |({27'd0, raw} & enable)}, {what, ": irq pins"});
  endtask

  virtual task run();
    rtm_job bad;
    rtm_job jobs[$];
    rtm_job extra;
    bit [31:0] status;
    bit [RTM_CMPL_W-1:0] record;
    bit [4:0] raw;
    int count;

    busy_memory();
    env.apb.write(RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);

    phase("halt the engine with an invalid descriptor");
    bad = pyramid_job("bad alpha", 32, 32, 1);
    bad.alpha2 = 0;
    env.submit(bad);
    env.wait_records(1, 2000, "error record of the invalid descriptor");
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_HALTED] && !status[RTM_STATUS_BUSY],
                      $sformatf("engine halted after the error (STATUS 0x%08h)", status));
    raw = 5'd1 << RTM_IRQ_ERROR;
    check_irq(raw, "after the error");

    phase("fill the descriptor queue while halted");
    for (int i = 0; i < RTM_DQ_DEPTH; i++) begin
      rtm_job job = pyramid_job($sformatf("queued %0d", i), 32, 32, 1);
      if (i % 2 == 1) job.levels = 2;
      env.submit(job);
      jobs.push_back(job);
    end
    env.wait_cycles(200);
    env.read_status(status);
    rtm_report::check_eq(status[RTM_STATUS_DQ_COUNT_LSB+:4], RTM_DQ_DEPTH,
                         "descriptor queue full while halted");
    rtm_report::check(status[RTM_STATUS_CQ_COUNT_LSB+:4] == 1 && status[RTM_STATUS_HALTED],
                      $sformatf("no job taken while halted (STATUS 0x%08h)", status));

    phase("ninth push is refused");
    extra = pyramid_job("overflow", 32, 32, 1);
    extra.write_registers(env.apb);
    env.push(extra, 1'b1);
    env.read_status(status);
    rtm_report::check_eq(status[RTM_STATUS_DQ_COUNT_LSB+:4], RTM_DQ_DEPTH,
                         "queue depth unchanged by the refused push");
    env.apb.read_check(RTM_REG_STICKY, 32'd1 << RTM_STICKY_OVERFLOW, "STICKY.OVERFLOW set");
    raw |= 5'd1 << RTM_IRQ_OVERFLOW;
    check_irq(raw, "after the overflow");

    phase("interrupt enable, status and clear");
    env.apb.write(RTM_REG_IRQ_EN, 0);
    check_irq(raw, "all interrupts disabled");
    env.apb.write(RTM_REG_IRQ_EN, 32'd1 << RTM_IRQ_OVERFLOW);
    check_irq(raw, "overflow enabled");
    env.apb.write(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_OVERFLOW);
    raw &= ~(5'd1 << RTM_IRQ_OVERFLOW);
    check_irq(raw, "overflow cleared");
    env.apb.write(RTM_REG_STICKY, 32'd1 << RTM_STICKY_OVERFLOW, 4'b1110);
    env.apb.read_check(RTM_REG_STICKY, 32'd1 << RTM_STICKY_OVERFLOW,
                       "STICKY.OVERFLOW kept by a clear without lane 0");
    env.apb.write(RTM_REG_STICKY, 32'd1 << RTM_STICKY_OVERFLOW);
    env.apb.read_check(RTM_REG_STICKY, 0, "STICKY.OVERFLOW cleared");
    env.apb.write(RTM_REG_IRQ_EN, 32'd1 << RTM_IRQ_ERROR);
    check_irq(raw, "error enabled");
    env.apb.write(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_ERROR);
    raw = 0;
    check_irq(raw, "error cleared");
    env.apb.write(RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);

    phase("resume; the engine stops when the completion queue is full");
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
    env.wait_records(RTM_CQ_DEPTH, job_timeout * 2, "completion queue filled");
    env.wait_cycles(500);
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_CQ_COUNT_LSB+:4] == RTM_CQ_DEPTH &&
                      status[RTM_STATUS_DQ_COUNT_LSB+:4] == 1 && !status[RTM_STATUS_BUSY],
                      $sformatf("last job waits for room in the completion queue (STATUS 0x%08h)",
                                status));
    raw = 5'd1 << RTM_IRQ_DONE;
    check_irq(raw, "jobs done");

    phase("pop records in submission order");
    env.pop_record(record);
    rtm_report::check_eq(record[RTM_CMPL_TAG_LSB+:32], bad.tag, "first record is the invalid job");
    rtm_report::check_eq(rtm_scoreboard::err_code_of(record), RTM_ERR_ALPHA,
                         "first record carries the alpha error");
    foreach (jobs[i]) begin
      if (i == RTM_DQ_DEPTH - 1) env.wait_records(1, job_timeout, "last queued job");
      env.pop_record(record);
      rtm_report::check_eq(record[RTM_CMPL_TAG_LSB+:32], jobs[i].tag,
                           $sformatf("record %0d in submission order", i + 1));
    end

    phase("empty completion queue");
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_CQ_COUNT_LSB+:4] == 0 &&
                      status[RTM_STATUS_DQ_COUNT_LSB+:4] == 0 && !status[RTM_STATUS_BUSY],
                      $sformatf("queues empty and engine idle (STATUS 0x%08h)", status));
    for (int i = 0; i < RTM_CMPL_W / 32; i++)
      env.apb.read_check(12'(RTM_REG_CQ_TAG + 4 * i), 0, "CQ register of an empty queue");
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_POP);
    env.read_status(status);
    rtm_report::check_eq(status[RTM_STATUS_CQ_COUNT_LSB+:4], 0, "pop of an empty queue ignored");
    count = int'(env.sb.jobs_checked);
    rtm_report::check_eq(count, RTM_DQ_DEPTH + 1, "records checked by the scoreboard");
  endtask
endclass
