// Traffic of a low job preempted twice at one level (design review R22)

class rtm_test_ctx_traffic_tri extends rtm_test_ctx_base;
  localparam longint TrafficLimit = 60_000_000;

  // Level whose SOLVE0 the first high job follows, and the frame mode
  int level;
  bit three_frame;

  function new(rtm_env test_env, int preempt_level, bit tri_mode = 1);
    super.new(test_env);
    level = preempt_level;
    three_frame = tri_mode;
    if (!three_frame) name = $sformatf("ctx_traffic_level%0d", level);
    else name = level == 4 ? "ctx_traffic_tri" : $sformatf("ctx_traffic_tri_level%0d", level);
  endfunction

  // The default job of the requirements at 1920x1080, in this test's frame mode
  function rtm_job full_size_job();
    rtm_job job;
    bit [31:0] in_base = env.alloc(rtm_luma_stride(1920) * 1080);
    job = env.new_job(three_frame ? "default three-frame, 1920x1080" : "default two-frame, 1920x1080",
                      1920, 1080, 4, in_base, rtm_luma_stride(1920),
                      env.alloc(rtm_pyramid_bytes(1920, 1080, 4)));
    if (three_frame) begin
      job.prev2_base = env.alloc(rtm_pyramid_bytes(1920, 1080, 4));
      job.three_frame = 1;
    end
    job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    job.caps = '{8'd4, 8'd8, 8'd16, 8'd16};
    job.flow_stride = rtm_flow_stride(960);
    job.conf_stride = 960;
    return job;
  endfunction

  virtual task run();
    rtm_job low, first, second, full;
    rtm_ctx_batch batches[$];
    rtm_copy_set copies[$];
    rtm_copy_set full_copies[$];
    rtm_plan plan, full_plan;
    bit [RTM_CMPL_W-1:0] record;
    int boundaries[$];
    int full_boundaries[$];
    longint read, written, full_read, full_write, projected;
    longint copy_read = 0;
    longint copy_write = 0;
    int solve0;
    int delay;
    string mode = three_frame ? "three-frame" : "two-frame";

    busy_memory();
    start_watching();
    set_mode(RTM_SCHED_CTX1_HIGH);

    // Three passes at the level of the preemptions, one elsewhere
    low = tex_job($sformatf("%s low, preempted at level %0d", mode, level), 128, 96, 4, 1, three_frame);
    low.caps[level-1] = 8'd3;
    image_job[0] = low;
    first = quick_job("high, after SOLVE0");
    second = quick_job("high, pushed during the RESTORE");

    phase($sformatf("first high job after the low job's SOLVE0 at level %0d", level));
    program_on(1, first);
    submit_on(0, low);
    wait_solve0(0, low, level, 80000);
    push_on(1, first);
    program_on(1, second);

    phase("second high job pushed during the RESTORE");
    while (event_cycle(CtxRecord, 1, first.tag) < 0) env.wait_cycles(4);
    wait_copy(0, 0, event_cycle(CtxRecord, 1, first.tag), 40000, "RESTORE after the first preemption");
    delay = $urandom_range(0, segment_beats(low, 2 * level) / 2);
    env.wait_cycles(delay);
    push_on(1, second);
    rtm_report::note($sformatf("%s: second push %0d cycles into the RESTORE", name, delay));
    expect_on(1, first, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(1, second, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(0, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    record = last_record_on(0);

    phase("two preemptions at one level, one low pass between");
    check_low_job(0, low, record, batches);
    rtm_report::check(batches.size() == 2,
                      $sformatf("%s: preempted twice (%0d)", low.describe(), batches.size()));
    if (!model_alone(low, plan, read, written)) return;
    solve0 = pass_index(plan, RTM_PASS_SOLVE0, level);
    boundaries = {solve0, solve0 + 1};
    check_planned_copies(0, low, record, boundaries, copies);
    rtm_report::check(copies.size() == 2 && copies[1].spill.size() == 1 &&
                      copies[1].spill[0].segment == 2 * level &&
                      copies[1].spill[0].addr == work_du(low, level) &&
                      copies[1].spill[0].bytes == rtm_image_flow_bytes(low.width, low.height, level),
                      $sformatf("%s: the rule gives du(%0d) alone for the second SPILL (%s)", name, level,
                                copies.size() == 2 ? rtm_copy_set::text(copies[1].spill) : "no second SPILL"));
    foreach (batches[k]) begin
      foreach (batches[k].spill[seg]) copy_write += 32 * batches[k].spill[seg];
      foreach (batches[k].restore[seg]) copy_read += 32 * batches[k].restore[seg];
    end
    rtm_report::note($sformatf("%s: the port shows %0d bytes of SPILL and %0d of RESTORE", name,
                               copy_write, copy_read));

    // Apply the same copies to the default job at full size
    phase($sformatf("the same copies on the default %s job at 1920x1080 against 60 MB", mode));
    full = full_size_job();
    if (!model_alone(full, full_plan, full_read, full_write)) return;
    solve0 = pass_index(full_plan, RTM_PASS_SOLVE0, level);
    full_boundaries = {solve0, solve0 + 1};
    rule_copies(full, full_plan, full_boundaries, full_copies);
    projected = full_read + full_write;
    foreach (full_copies[k])
      projected += rtm_copy_set::total(full_copies[k].spill) + rtm_copy_set::total(full_copies[k].restore);
    rtm_report::note($sformatf("%s: full-size default %s job alone %0d bytes, with these copies %0d bytes",
                               name, mode, full_read + full_write, projected));
    rtm_report::check(projected <= TrafficLimit,
                      $sformatf("%s: the copies of two preemptions at level %0d keep a default %s job at 1920x1080 within 60 MB (%0d bytes)",
                                name, level, mode, projected));
  endtask
endclass
