// High context pushing jobs without pause during a low job (design review R19)

class rtm_test_ctx_high_flood extends rtm_test_ctx_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "ctx_high_flood";
  endfunction

  // Run a low job while the other context keeps two jobs queued at all times
  task run_flooded(int low, rtm_job job, bit check_no_cut);
    int high = 1 - low;
    rtm_ctx_batch batches[$];
    bit [RTM_CMPL_W-1:0] record;
    bit [31:0] status;
    longint cycles, bound, start;
    rtm_plan plan = new(env.stages, job, env.chain_w);
    int passes;

    set_mode(low == 0 ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH);
    image_job[low] = job;
    submit_on(low, job);
    start = cycle();
    while (event_cycle(CtxTake, low, job.tag) < 0 && cycle() < start + 20000) env.wait_cycles(4);
    start_background(high, quick_job($sformatf("flood of context %0d", high)), 2);
    expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    record = last_record_on(low);
    stop_background(high, 200000);

    // Preemption fields, batches and progress
    check_low_job(low, job, record, batches);
    rtm_report::check(batches.size() >= 3,
                      $sformatf("%s: the flood preempted the low job %0d times, at least 3 expected",
                                job.describe(), batches.size()));
    foreach (batches[k])
      rtm_report::check(batches[k].jobs + batches[k].late_pushes >= batches[k].queued,
                        $sformatf("%s: preemption %0d runs every job queued at its start (%0d of %0d)",
                                  job.describe(), k + 1, batches[k].jobs, batches[k].queued));
    if (plan.from_model(0)) begin
      passes = plan.passes.size();
      rtm_report::check(batches.size() < passes,
                        $sformatf("%s: %0d preemptions, fewer than its %0d passes alone",
                                  job.describe(), batches.size(), passes));
    end else begin
      rtm_report::fail($sformatf("%s: model pass list", job.describe()));
    end

    // Check the deadline bound in engine time
    status = record[RTM_CMPL_STATUS_LSB+:32];
    cycles = field(record, RTM_CMPL_CYCLES_LSB);
    bound = longint'(job.budget) + overrun_limit(job);
    rtm_report::note($sformatf("%s: budget %0d, CQ_CYCLES %0d, CQ_PREEMPT_CYCLES %0d, %0d preemptions, CQ_STATUS 0x%08h",
                               job.describe(), job.budget, cycles,
                               field(record, RTM_CMPL_PREEMPT_CYCLES_LSB), batches.size(), status));
    rtm_report::check(cycles <= bound,
                      $sformatf("%s: %0d cycles of engine time within the deadline bound of %0d",
                                job.describe(), cycles, bound));
    if (check_no_cut)
      rtm_report::check(!status[RTM_CQS_DEADLINE],
                        $sformatf("%s: no DEADLINE with the budget at the nominal job length (CQ_STATUS 0x%08h)",
                                  job.describe(), status));
  endtask

  virtual task run();
    rtm_job job;
    rtm_plan plan;

    steady_memory();
    start_watching();

    // Without an image every low pass makes requests. The budget is the
    // nominal job, so the deadline counter must stop while the job waits.
    phase("context 0 low, two levels without an image, budget at the nominal job length");
    job = tex_job("low, two levels", 128, 96, 2, 2);
    job.caps = '{8'd3, 8'd2, 8'd0, 8'd0};
    plan = new(env.stages, job, env.chain_w);
    job.budget = 32'(plan.job_nominal());
    run_flooded(0, job, 1);

    phase("context 1 low, four levels with an image, budget cutting the job");
    job = tex_job("low, four levels", 128, 96, 4, 2);
    job.caps = '{8'd2, 8'd2, 8'd2, 8'd2};
    plan = new(env.stages, job, env.chain_w);
    job.budget = 32'(pyr_nominal(job) + (plan.job_nominal() - pyr_nominal(job)) * 6 / 10);
    run_flooded(1, job, 0);
  endtask
endclass
