// Full-size run of two cameras: a default high job during a default low job

class rtm_test_target_two_camera extends rtm_test_ctx;
  // Requirement figures
  localparam longint LatencyLimit = 6_000_000;
  localparam longint TrafficLimit = 60_000_000;

  // B_sw of the start latency bound (Microarchitecture, section Scheduler)
  localparam longint BoundaryCycles = 64;

  bit level3_seen = 0;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "target_two_camera";
    job_timeout = 14_000_000;
  endfunction

  // Note the first read of the low job's level-3 pyramids, which only its
  // first level-3 pass makes
  task watch_level3(rtm_job job);
    bit [31:0] offset = rtm_pyramid_level_offset(job.width, job.height, 3);
    longint bytes = longint'(rtm_luma_stride(rtm_level_width(job.width, 3))) *
        rtm_level_height(job.height, 3);
    while (!level3_seen) begin
      @(posedge env.sys.clk);
      if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1 &&
          env.axi_vif.arid[RTM_AXI_ID_CTX_BIT] == 1'b0 &&
          (rtm_ctx_monitor::in_linear(env.axi_vif.araddr, env.axi_vif.araddr, job.pyr_base + offset,
                                      bytes) ||
           rtm_ctx_monitor::in_linear(env.axi_vif.araddr, env.axi_vif.araddr, job.prev_base + offset,
                                      bytes)))
        level3_seen = 1;
    end
  endtask

  virtual task run();
    rtm_job low, high;
    rtm_plan plan;
    longint pushed_at, high_start, high_wait, bound = 0, worst_copies = 0, worst_pass = 0;
    int worst = 0;
    longint high_cycles, high_wall, low_cycles, low_wall, low_traffic;

    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
    foreach (env.sbs[c]) env.sbs[c].verbose_check = 1;

    phase("default low job on context 0 and default high job on context 1, 1920x1080, pyramids preloaded");
    low = preloaded_job("low", 1920, 1080, 4, 1, 1);
    low.caps = '{8'd4, 8'd8, 8'd16, 8'd16};
    high = preloaded_job("high", 1920, 1080, 4, 1, 2);
    high.caps = '{8'd4, 8'd8, 8'd16, 8'd16};
    env.write_sched(high_mode(1));
    high.write_registers(env.apb, 1);

    env.submit(low, 0, 0);
    fork
      watch_level3(low);
    join_none
    while (!level3_seen && env.sb.now < 12_000_000) env.wait_cycles(1);
    rtm_report::check(level3_seen, "the low job started level 3");
    pushed_at = env.sb.now;
    env.push(high, 0, 1);
    phase($sformatf("high job pushed at cycle %0d, during the low job's first level-3 pass", pushed_at));
    wait_taken(1, 2_000_000, high.describe());
    high_start = env.sbs[1].in_progress() ? env.sbs[1].running[0].start : env.sb.now;
    env.expect_record(high, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout, 1);
    high_cycles = longint'(env.sbs[1].last_record[RTM_CMPL_CYCLES_LSB+:32]);
    high_wall = env.sbs[1].last_record_at - high_start;
    env.expect_record(low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout, 0);
    low_cycles = longint'(env.sbs[0].last_record[RTM_CMPL_CYCLES_LSB+:32]);
    low_wall = env.sbs[0].last_job_cycles;
    low_traffic = env.sbs[0].last_rd_bytes + env.sbs[0].last_wr_bytes;

    // W_h over the passes of the low job alone: the copies of the images
    // before and after each pass, and its nominal length
    plan = new(env.stages, low, env.chain_w);
    plan.set_spad(env.spad_en, env.spad_kib);
    env.sbs[0].select_model();
    if (!plan.from_model(0)) rtm_report::fail("model pass list of the low job");
    env.sbs[0].release_model();
    foreach (plan.passes[i]) begin
      rtm_pass_t pass = plan.passes[i];
      longint copies = rtm_plan::copy_nominal(plan.image_beats_after(pass.kind, pass.level));
      longint term;
      if (i > 0)
        copies += rtm_plan::copy_nominal(plan.image_beats_after(plan.passes[i-1].kind,
                                                                plan.passes[i-1].level));
      term = copies + pass.nominal;
      if (term > bound) begin
        bound = term;
        worst = i;
        worst_copies = copies;
        worst_pass = pass.nominal;
      end
    end
    bound += BoundaryCycles;
    high_wait = high_start - pushed_at;

    rtm_report::note($sformatf("two-camera: high job waited %0d cycles from its push, W_h %0d (pass %0d, %s%0d: %0d nominal, %0d of copies, and %0d boundary cycles)",
                               high_wait, bound, worst, rtm_plan::kind_name(plan.passes[worst].kind),
                               plan.passes[worst].level, worst_pass, worst_copies, BoundaryCycles));
    rtm_report::note($sformatf("two-camera: high job %0d cycles (record), %0d from its start to its record, limit %0d",
                               high_cycles, high_wall, LatencyLimit));
    rtm_report::note($sformatf("two-camera: low job %0d engine cycles (record), %0d cycles preempted, %0d wall cycles, %0d preemptions, limit %0d",
                               low_cycles, env.sbs[0].last_record[RTM_CMPL_PREEMPT_CYCLES_LSB+:32],
                               low_wall, env.sbs[0].last_record[RTM_CMPL_PREEMPTS_LSB+:32],
                               LatencyLimit));
    rtm_report::note($sformatf("two-camera: low job read %0d bytes, wrote %0d bytes, total %0d, limit %0d",
                               env.sbs[0].last_rd_bytes, env.sbs[0].last_wr_bytes, low_traffic,
                               TrafficLimit));
    rtm_report::check(high_wait <= bound, "high job's start within W_h");
    rtm_report::check(high_cycles <= LatencyLimit && high_wall <= LatencyLimit,
                      "high job within 6.0 million cycles from its start");
    rtm_report::check(low_cycles <= LatencyLimit, "low job within 6.0 million cycles of its own engine time");
    rtm_report::check(env.sbs[0].last_record[RTM_CMPL_PREEMPTS_LSB+:32] == 1, "low job preempted once");
    if (env.spad_en) rtm_report::check(low_traffic < TrafficLimit, "low job's traffic under 60 MB");
  endtask
endclass
