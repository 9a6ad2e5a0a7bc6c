// Full-size runs outside CI: three-frame job, deadline bound, striped level 3

class rtm_test_full_size extends rtm_test_spad_base;
  // Requirement figures
  localparam longint LatencyLimit = 6_000_000;
  localparam longint TrafficLimit = 60_000_000;

  function new(rtm_env test_env);
    super.new(test_env);
    job_timeout = 14_000_000;
  endfunction

  // Memory model the deadline bound assumes
  function void required_memory();
    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
  endfunction

  function void report_job(rtm_job job);
    longint traffic = env.sb.last_rd_bytes + env.sb.last_wr_bytes;
    rtm_report::note($sformatf("%s: job cycles %0d (record), %0d (bus), limit %0d", name,
                               last_cycles(), env.sb.last_job_cycles, LatencyLimit));
    rtm_report::note($sformatf("%s: read %0d bytes, written %0d bytes, total %0d, limit %0d", name,
                               env.sb.last_rd_bytes, env.sb.last_wr_bytes, traffic, TrafficLimit));
    rtm_report::note($sformatf("%s: passes %0d/%0d/%0d/%0d, %0d clamped, CQ_STATUS 0x%08h", name,
                               passes_at(1), passes_at(2), passes_at(3), passes_at(4),
                               last_clamped(), last_status()));
  endfunction
endclass

class rtm_test_target_three_frame extends rtm_test_full_size;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "target_three_frame";
  endfunction

  virtual task run();
    rtm_job job;
    longint traffic;
    required_memory();
    phase("three-frame default job, 1920x1080, four levels, default caps, pyramids preloaded");
    job = tex_job("three-frame default", 1920, 1080, 4, 1, 1);
    job.caps = '{8'd4, 8'd8, 8'd16, 8'd16};
    run_job(job);
    report_job(job);
    traffic = env.sb.last_rd_bytes + env.sb.last_wr_bytes;
    rtm_report::check(last_cycles() <= LatencyLimit && env.sb.last_job_cycles <= LatencyLimit,
                      "latency of the three-frame default job within 6.0 million cycles");
    if (env.spad_en)
      rtm_report::check(traffic < TrafficLimit, "traffic of the three-frame default job under 60 MB");
  endtask
endclass

class rtm_test_target_deadline extends rtm_test_full_size;
  bit slow;

  function new(rtm_env test_env, bit slow_memory);
    super.new(test_env);
    slow = slow_memory;
    name = slow ? "target_deadline_slow" : "target_deadline";
  endfunction

  virtual task run();
    rtm_job job;
    longint budget, allowed, overrun;
    bit [31:0] status;

    if (slow) begin
      env.mem.lat_min = 400;
      env.mem.lat_max = 400;
      env.mem.stall_pct = 50;
    end else begin
      required_memory();
    end

    // Refuse in the nominal middle of level 2: a check there adds one pass and the write-out
    job = tex_job("deadline", 1920, 1080, 4, 1);
    job.caps = '{8'd4, 8'd8, 8'd16, 8'd16};
    budget = pyr_nominal(job) + level_nominal(job, 4) + level_nominal(job, 3) +
        level_nominal(job, 2) / 2 + iterate_nominal(480, 270) + copy_nominal(480, 270) +
        copy_nominal(960, 540);
    job.budget = 32'(budget);
    allowed = overrun_limit(job);
    phase($sformatf("default job, budget %0d cycles, memory latency %0d, %0d %% stalls", budget,
                    env.mem.lat_max, env.mem.stall_pct));
    run_job(job);
    report_job(job);

    status = last_status();
    overrun = last_cycles() - budget;
    rtm_report::note($sformatf("%s: budget %0d, job %0d cycles, overrun %0d against the bound's %0d",
                               name, budget, last_cycles(), overrun, allowed));
    rtm_report::check(status[RTM_CQS_DEADLINE],
                      $sformatf("%s: the budget ended the job (CQ_STATUS 0x%08h)", name, status));
    if (slow) begin
      rtm_report::note($sformatf("%s: characterization only, the bound assumes the required memory",
                                 name));
    end else begin
      rtm_report::check(status[RTM_CQS_DL_LEVEL_LSB+:3] inside {1, 2},
                        $sformatf("%s: cut at level 1 or 2 (CQ_STATUS 0x%08h)", name, status));
      rtm_report::check(last_cycles() <= budget + allowed,
                        $sformatf("%s: %0d cycles within budget %0d plus %0d", name,
                                  last_cycles(), budget, allowed));
    end
  endtask
endclass

// Full-size job on a short chain line, level 3 striped with the scratchpad (design review R15)
class rtm_test_target_stripe_spad extends rtm_test_full_size;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "target_stripe_spad";
  endfunction

  virtual task run();
    rtm_job job;
    int reads, writes;

    required_memory();
    rtm_report::check(env.spad_en && rtm_level_width(1920, 3) > env.stripe_w &&
                      rtm_level_width(1920, 4) <= env.stripe_w,
                      $sformatf("levels 1 to 3 striped on a %0d-pixel chain with the scratchpad",
                                env.stripe_w));
    phase("1920x1080, four levels, caps 1, 2, 8, 8");
    job = tex_job("striped full size", 1920, 1080, 4, 1);
    job.caps = '{8'd1, 8'd2, 8'd8, 8'd8};
    run_logged(job);
    report_job(job);
    check_placement(job);
    check_counters(job);
    reads = requests_in(work_du2(job, 3), work_end(job, 3), 0);
    writes = requests_in(work_du2(job, 3), work_end(job, 3), 1);
    rtm_report::check(reads > 0 && writes > 0,
                      $sformatf("second du plane of level 3 in the work buffer (%0d AR, %0d AW)",
                                reads, writes));
  endtask
endclass
