// Four flow levels: caps, ZERO passes, early stop and the deadline

class rtm_test_four_levels extends rtm_test;
  localparam int Width = 128;
  localparam int Height = 96;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "four_levels";
  endfunction

  function rtm_job four_level_job(string label, bit [7:0] caps[4]);
    rtm_job job = preloaded_job(label, Width, Height, 4, 1);
    job.caps = caps;
    return job;
  endfunction

  virtual task run();
    rtm_job job;
    longint budgets[$] = '{1, 6000, 15000, 30000};

    busy_memory();

    phase("caps 2, 1, 3, 2 from level 1 to level 4");
    job = four_level_job("mixed caps", '{8'd2, 8'd1, 8'd3, 8'd2});
    run_job(job);

    phase("a cap of zero at level 2 gives a ZERO pass");
    job = four_level_job("zero cap", '{8'd1, 8'd0, 8'd2, 8'd1});
    run_job(job);

    phase("early stop on the first pass of every level");
    job = four_level_job("early stop", '{8'd3, 8'd3, 8'd3, 8'd3});
    job.thresh = 16'hFFFF;
    run_job(job);
    rtm_report::check(env.sb.last_record[RTM_CMPL_STATUS_LSB+RTM_CQS_EARLY_LSB+:4] != 0,
                      $sformatf("early stop flagged (CQ_STATUS 0x%08h)",
                                env.sb.last_record[RTM_CMPL_STATUS_LSB+:32]));

    foreach (budgets[i]) begin
      longint cycles, allowed;
      rtm_plan plan;
      phase($sformatf("deadline with a budget of %0d cycles", budgets[i]));
      job = four_level_job($sformatf("budget %0d", budgets[i]), '{8'd3, 8'd3, 8'd3, 8'd3});
      job.budget = 32'(budgets[i]);
      plan = new(env.stages, job, env.chain_w);
      allowed = plan.overrun_limit();
      run_job(job);
      cycles = longint'(env.sb.last_record[RTM_CMPL_CYCLES_LSB+:32]);
      rtm_report::check(cycles <= budgets[i] + allowed,
                        $sformatf({"job of %0d cycles within budget %0d plus %0d, the longer of PYR ",
                                   "and the longest level-1 pass"}, cycles, budgets[i], allowed));
    end
  endtask
endclass
