// Stray R and B responses

class rtm_test_stray extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "stray";
  endfunction

  task wait_sent(int unsigned count, string what);
    longint deadline = env.sb.now + 5000;
    while (env.mem.stray_sent < count && env.sb.now < deadline) env.wait_cycles(1);
    rtm_report::check(env.mem.stray_sent >= count,
                      $sformatf("%s: %0d stray responses taken by the block", what,
                                env.mem.stray_sent));
  endtask

  virtual task run();
    rtm_job job;

    busy_memory();
    env.apb.write(RTM_REG_IRQ_EN, 32'd1 << RTM_IRQ_STRAY);

    phase("stray responses while idle");
    env.mem.inject_stray_r(RTM_CH_RD0);
    env.mem.inject_stray_b(RTM_CH_WR0);
    wait_sent(2, "idle");
    env.apb.read_check(RTM_REG_STICKY, 32'd1 << RTM_STICKY_STRAY, "STICKY.STRAY set while idle");
    env.apb.read_check(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_STRAY, "IRQ_RAW.STRAY set while idle");
    rtm_report::check(env.sys.irq === 2'b01, "irq of context 0 raised by the stray responses");
    env.apb.write(RTM_REG_STICKY, 32'd1 << RTM_STICKY_STRAY);
    env.apb.write(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_STRAY);
    env.apb.read_check(RTM_REG_STICKY, 0, "STICKY.STRAY cleared");
    rtm_report::check(env.sys.irq === 2'b00, "irq cleared");

    phase("stray responses during a job on idle IDs");
    job = preloaded_job("with strays", 64, 48, 1, 3);
    env.submit(job);
    wait_reads_in_flight(200, 20000, "traffic running");
    env.mem.inject_stray_r(RTM_CH_RD2);
    env.mem.inject_stray_b(15);
    wait_sent(4, "during the job");
    env.expect_record(job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    env.apb.read_check(RTM_REG_STICKY, 32'd1 << RTM_STICKY_STRAY, "STICKY.STRAY set by the job's strays");
    env.apb.read_check(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_STRAY, "IRQ_RAW.STRAY set", 32'd1 << RTM_IRQ_STRAY);

    phase("random strays on idle IDs through a whole job");
    env.mem.stray_pct = 2;
    job = preloaded_job("random strays", 66, 34, 1, 3);
    run_job(job);
    env.mem.stray_pct = 0;
    rtm_report::note($sformatf("stray: %0d stray responses sent in all", env.mem.stray_sent));
  endtask
endclass
