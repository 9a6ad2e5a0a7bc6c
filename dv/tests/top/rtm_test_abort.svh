// Abort with reads in flight

class rtm_test_abort extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "abort";
  endfunction

  virtual task run();
    rtm_job victim;
    rtm_job dropped[2];
    rtm_job after;
    bit [31:0] status;
    longint deadline;

    busy_memory();
    env.apb.write(RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);

    phase("abort while idle does nothing");
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ABORT);
    env.wait_cycles(50);
    env.read_status(status);
    rtm_report::check(!status[RTM_STATUS_BUSY] && status[RTM_STATUS_CQ_COUNT_LSB+:4] == 0,
                      $sformatf("no record from an idle abort (STATUS 0x%08h)", status));

    phase("start a job, queue two more, wait for reads in flight");
    victim = preloaded_job("aborted", 64, 48, 1, 3);
    env.submit(victim);
    foreach (dropped[i]) begin
      dropped[i] = preloaded_job($sformatf("dropped %0d", i), 32, 32, 1, 1);
      env.submit(dropped[i]);
    end
    wait_reads_in_flight($urandom_range(300, 1500), 20000, "before the abort");

    phase("abort and wait for the drained status");
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ABORT);
    deadline = env.sb.now + 20000;
    do begin
      env.read_status(status);
      if (status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY] && !status[RTM_STATUS_ABORTING])
        break;
    end while (env.sb.now < deadline);
    rtm_report::check(status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY],
                      $sformatf("drained and idle after the abort (STATUS 0x%08h)", status));
    rtm_report::check(env.mem.outstanding() == 0,
                      $sformatf("nothing outstanding at the memory (%0d)", env.mem.outstanding()));
    rtm_report::check_eq(status[RTM_STATUS_DQ_COUNT_LSB+:4], 0, "descriptor queue emptied");
    env.sb.drop_pending();
    env.expect_record(victim, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    env.apb.read_check(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_ABORTED, "IRQ_RAW.ABORTED",
                       32'd1 << RTM_IRQ_ABORTED);
    rtm_report::check(env.sys.irq === 2'b01, "irq of context 0 raised by the abort");
    env.apb.write(RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    env.wait_cycles(200);
    env.read_status(status);
    rtm_report::check_eq(status[RTM_STATUS_CQ_COUNT_LSB+:4], 0, "dropped jobs leave no record");

    phase("a new job works after the abort");
    after = preloaded_job("after abort", 64, 48, 1, 3);
    run_job(after);

    phase("abort, drained, then a reset of the block alone");
    victim = preloaded_job("aborted before a lone reset", 64, 48, 1, 3);
    env.submit(victim);
    wait_reads_in_flight($urandom_range(300, 1500), 20000, "before the second abort");
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ABORT);
    deadline = env.sb.now + 20000;
    do begin
      env.read_status(status);
      if (status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_ABORTING]) break;
    end while (env.sb.now < deadline);
    rtm_report::check(status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_ABORTING],
                      $sformatf("drained before the lone reset (STATUS 0x%08h)", status));
    env.expect_record(victim, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    env.reset_block(4, 0);
    first_cycle_read(RTM_REG_STATUS, 32'd1 << RTM_STATUS_DRAINED, "STATUS after the lone reset");
    rtm_report::check(env.mem.outstanding() == 0, "memory kept nothing outstanding over the reset");

    phase("a new job works after the lone reset");
    after = preloaded_job("after lone reset", 64, 48, 1, 3);
    run_job(after);
  endtask
endclass
