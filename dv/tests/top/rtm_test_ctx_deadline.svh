// Deadline of low and high jobs under preemption (design review R21)

class rtm_test_ctx_deadline extends rtm_test_ctx_base;
  // B_sw of the start latency bound, from the microarchitecture specification
  localparam int BoundaryCycles = 64;

  // Cycles an engine-time count may differ from the bus events that bound it
  localparam int TimeSlack = 16;

  int cut_jobs[2];
  int preempted_cut_jobs[2];

  // A high job pushed before the mode made its context high waits from the mode write
  longint mode_written = 0;

  // A budget that refuses the first check, so that the job ends without flow
  bit no_flow;

  function new(rtm_env test_env, bit first_check);
    super.new(test_env);
    no_flow = first_check;
    name = no_flow ? "ctx_deadline_no_flow" : "ctx_deadline";
  endfunction

  // Three levels of 64x48: level 3 holds a scratchpad image. The budget is
  // PYR and a share of the rest of the nominal job.
  function rtm_job swept_job(string label, int budget_percent);
    rtm_job job = tex_job(label, 64, 48, 3, 2);
    rtm_plan plan;
    job.caps = '{8'd2, 8'd2, 8'd2, 8'd0};
    plan = new(env.stages, job, env.chain_w);
    job.budget = 32'(pyr_nominal(job) + 1 +
                     (plan.job_nominal() - pyr_nominal(job)) * budget_percent / 100);
    return job;
  endfunction

  // Run one low job under a flood of the other context that starts at its take
  task run_low(int low, rtm_job job, rtm_job model);
    int high = 1 - low;
    image_job[low] = job;
    submit_on(low, job);
    while (event_cycle(CtxTake, low, job.tag) < 0) env.wait_cycles(4);
    resume_flood(high, model, 1);
    expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    pause_flood(high);
    check_job(low, job, model);
  endtask

  // High jobs with flow and a budget that cuts some of them
  function rtm_job flood_job(string label);
    rtm_job job = preloaded_job(label, 32, 32, 1, 1);
    rtm_plan plan = new(env.stages, job, env.chain_w);
    job.budget = 32'(pyr_nominal(job) + 1 + (plan.job_nominal() - pyr_nominal(job)) * 7 / 10);
    return job;
  endfunction

  // Engine-time bound of a low job and the start bound of every high job taken while it ran
  task check_job(int low, rtm_job job, rtm_job high_model);
    int high = 1 - low;
    rtm_ctx_batch batches[$];
    bit [RTM_CMPL_W-1:0] record = last_record_on(low);
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    longint cycles = field(record, RTM_CMPL_CYCLES_LSB);
    longint budget = longint'(job.budget);
    longint start = event_cycle(CtxTake, low, job.tag);
    longint finish = event_cycle(CtxRecord, low, job.tag);
    longint start_bound = start_latency(job) + BoundaryCycles;
    longint last_high_record = -1;
    longint longest_wait = 0;
    int starts = 0;
    string what = $sformatf("%s, budget %0d", job.describe(), budget);

    check_low_job(low, job, record, batches);
    rtm_report::note($sformatf("%s: CQ_CYCLES %0d, CQ_PREEMPTS %0d, CQ_PREEMPT_CYCLES %0d, CQ_STATUS 0x%08h",
                               what, cycles, field(record, RTM_CMPL_PREEMPTS_LSB),
                               field(record, RTM_CMPL_PREEMPT_CYCLES_LSB), status));
    rtm_report::check(cycles <= budget + overrun_limit(job),
                      $sformatf("%s: %0d cycles of engine time within the deadline bound of %0d",
                                what, cycles, budget + overrun_limit(job)));

    // Passes end within their nominal lengths on this memory, and every
    // launch reserved a SPILL and a RESTORE, so no preemption takes the job
    // past the budget itself
    rtm_report::check(cycles <= budget + TimeSlack,
                      $sformatf("%s: %0d cycles of engine time within the budget and %0d cycles",
                                what, cycles, TimeSlack));
    if (status[RTM_CQS_DEADLINE]) begin
      cut_jobs[low]++;
      if (batches.size() > 0) preempted_cut_jobs[low]++;
    end

    // Start of every high job that waited for the low job
    foreach (events[i]) begin
      longint ready, waited;
      int pushed;
      if (events[i].ctx != high || events[i].cycle <= start || events[i].cycle > finish) continue;
      if (events[i].kind == CtxRecord) begin
        last_high_record = events[i].cycle;
        continue;
      end
      if (events[i].kind != CtxTake) continue;
      pushed = takes_before(high, events[i].cycle);
      if (pushed >= push_cycles[high].size()) continue;
      ready = push_cycles[high][pushed];
      if (last_high_record > ready) ready = last_high_record;
      if (mode_written > ready) ready = mode_written;
      if (ready < start) continue;
      waited = events[i].cycle - ready;
      starts++;
      if (waited > longest_wait) longest_wait = waited;
      rtm_report::check(waited <= start_bound,
                        $sformatf("%s: high job tag 0x%0h taken %0d cycles after it was ready, W_h %0d",
                                  what, events[i].tag, waited, start_bound));
    end
    rtm_report::note($sformatf("%s: %0d high jobs started while it ran, the longest wait %0d cycles, W_h %0d",
                               what, starts, longest_wait, start_bound));
  endtask

  // Wall-time bound of the high jobs, which are never preempted
  task check_high_records(int high, rtm_job model);
    longint bound = longint'(model.budget) + overrun_limit(model);
    longint longest = 0;
    int count = 0;
    while (popped[high].size() > 0) begin
      bit [RTM_CMPL_W-1:0] record = popped[high].pop_front();
      bit [31:0] tag = record[RTM_CMPL_TAG_LSB+:32];
      longint take = event_cycle(CtxTake, high, tag);
      longint finish = event_cycle(CtxRecord, high, tag);
      longint wall = finish - take;
      count++;
      if (wall > longest) longest = wall;
      rtm_report::check(field(record, RTM_CMPL_PREEMPTS_LSB) == 0 &&
                        field(record, RTM_CMPL_PREEMPT_CYCLES_LSB) == 0,
                        $sformatf("high job tag 0x%0h never preempted", tag));
      rtm_report::check(take >= 0 && finish >= 0 && wall <= bound &&
                        wall <= longint'(model.budget) + TimeSlack,
                        $sformatf("high job tag 0x%0h: %0d cycles from take to record, budget %0d, bound %0d",
                                  tag, wall, model.budget, bound));
    end
    rtm_report::note($sformatf("%s: %0d high jobs of context %0d, the longest %0d cycles from take to record, budget %0d",
                               name, count, high, longest, model.budget));
  endtask

  task sweep(int low);
    int high = 1 - low;
    rtm_job model = flood_job($sformatf("high, context %0d", high));
    int percents[9] = '{36, 37, 38, 40, 43, 46, 47, 48, 50};
    rtm_job job;
    bit [31:0] status;

    set_mode(mode_with_low(low));
    start_background(high, null, 0);
    if (no_flow) begin
      phase($sformatf("context %0d low: budget of PYR alone under a flood of context %0d", low, high));
      job = swept_job($sformatf("low, context %0d, cut before any flow", low), 0);
      run_low(low, job, model);
      status = last_record_on(low)[RTM_CMPL_STATUS_LSB+:32];
      rtm_report::check(status[RTM_CQS_DEADLINE] && status[RTM_CQS_NO_FLOW] &&
                        field(last_record_on(low), RTM_CMPL_PREEMPTS_LSB) == 1,
                        $sformatf("%s: DEADLINE and NO_FLOW after one preemption (CQ_STATUS 0x%08h, %0d preemptions)",
                                  job.describe(), status,
                                  field(last_record_on(low), RTM_CMPL_PREEMPTS_LSB)));
    end else begin
      phase($sformatf("context %0d low: budget sweep under a flood of context %0d", low, high));
      foreach (percents[i])
        run_low(low, swept_job($sformatf("low, context %0d, %0d %%", low, percents[i]),
                               percents[i]), model);

      phase($sformatf("context %0d low: equal mode at the start, context %0d high from level 3",
                      low, high));
      set_mode(RTM_SCHED_EQUAL);
      job = swept_job($sformatf("low, context %0d, mode change", low), 42);
      image_job[low] = job;
      submit_on(low, job);
      while (event_cycle(CtxTake, low, job.tag) < 0) env.wait_cycles(4);
      resume_flood(high, model, 1);
      wait_solve0(low, job, 3, 80000);
      env.wait_cycles($urandom_range(0, 3000));
      set_mode(mode_with_low(low));
      mode_written = cycle();
      expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
      pause_flood(high);
      check_job(low, job, model);
      mode_written = 0;
      rtm_report::check(field(last_record_on(low), RTM_CMPL_PREEMPTS_LSB) > 0,
                        "the mode write preempted the job that started in equal mode");
    end
    stop_background(high, 200000);
    check_high_records(high, model);
  endtask

  virtual task run();
    steady_memory();
    start_watching();
    for (int c = 0; c < 2; c++) env.sbs[c].memory_nominal = 1;
    sweep(0);
    sweep(1);
    if (!no_flow)
      for (int c = 0; c < 2; c++)
        rtm_report::check(cut_jobs[c] > 0 && preempted_cut_jobs[c] > 0,
                          $sformatf("test sensitive: %0d low jobs of context %0d cut by the budget, %0d of them preempted",
                                    cut_jobs[c], c, preempted_cut_jobs[c]));
  endtask
endclass
