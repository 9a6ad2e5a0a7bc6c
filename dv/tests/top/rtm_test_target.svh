// Full-size default job: latency and traffic targets

class rtm_test_target extends rtm_test;
  // Requirement figures
  localparam longint LatencyLimit = 6_000_000;
  localparam longint TrafficLimit = 60_000_000;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "target_default";
    job_timeout = 12_000_000;
  endfunction

  virtual task run();
    rtm_job job;
    longint cycles, traffic;

    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
    env.sb.verbose_check = 1;

    phase("default job, 1920x1080, four levels, default caps, pyramid preloaded");
    job = preloaded_job("default", 1920, 1080, 4, 1);
    job.caps = '{8'd4, 8'd8, 8'd16, 8'd16};
    run_job(job);

    cycles = longint'(env.sb.last_record[RTM_CMPL_CYCLES_LSB+:32]);
    traffic = env.sb.last_rd_bytes + env.sb.last_wr_bytes;
    rtm_report::note($sformatf("target: job cycles %0d (record), %0d (bus), limit %0d", cycles,
                               env.sb.last_job_cycles, LatencyLimit));
    rtm_report::note($sformatf("target: read %0d bytes, written %0d bytes, total %0d, limit %0d",
                               env.sb.last_rd_bytes, env.sb.last_wr_bytes, traffic, TrafficLimit));
    rtm_report::check(cycles <= LatencyLimit && env.sb.last_job_cycles <= LatencyLimit,
                      "latency of the default job within 6.0 million cycles");
    if (env.spad_en)
      rtm_report::check(traffic < TrafficLimit, "traffic of the default job under 60 MB");
    else
      rtm_report::note("target: traffic limit applies to builds with the scratchpad, reported only");
    check_passes(job);
  endtask

  // Every pass seen at the port against its nominal length, and the rate of
  // the SOLVE passes at levels 1 and 2 from their launch to their last write
  // response. The launch is known only to a window, so each figure is a
  // range. A pass after one in the scratchpad has a launch window as wide as
  // that pass, so its length is printed but not checked.
  function void check_passes(rtm_job job);
    rtm_plan plan = env.sb.last_plan;
    if (plan == null || plan.job.tag != job.tag) begin
      rtm_report::fail("target: no pass times of the default job");
      return;
    end
    foreach (plan.passes[i]) begin
      rtm_pass_t pass = plan.passes[i];
      longint pixels = longint'(rtm_level_width(job.width, pass.level)) *
          rtm_level_height(job.height, pass.level);
      string what = $sformatf("target: pass %0d, %s%0d", i, rtm_plan::kind_name(pass.kind),
                              pass.level);
      bit after_port = i == 0 || (plan.passes[i-1].last_response >= 0 &&
                                  plan.passes[i-1].spad_beats == 0);
      if (pass.last_response < 0 || pass.spad_beats != 0) continue;
      rtm_report::note($sformatf("%s: length %0d to %0d, nominal %0d%s", what, plan.length_low(i),
                                 plan.length_high(i), pass.nominal,
                                 after_port ? "" : ", after a pass in the scratchpad, not checked"));
      if (after_port)
        rtm_report::check(plan.length_high(i) <= pass.nominal,
                          $sformatf("%s: length up to %0d within the nominal %0d", what,
                                    plan.length_high(i), pass.nominal));
      if (pass.kind == RTM_PASS_SOLVE && pass.level <= 2)
        rtm_report::note($sformatf("%s: rate %0.3f to %0.3f pixels a clock", what,
                                   real'(pixels) / real'(plan.length_high(i)),
                                   real'(pixels) / real'(plan.length_low(i))));
    end
  endfunction
endclass
