// Traffic of a three-frame low job preempted twice (design review R22)

class rtm_test_ctx_traffic_tri extends rtm_test_ctx_base;
  localparam longint TrafficLimit = 60_000_000;

  // Level whose SOLVE0 the first high job follows
  int level;

  function new(rtm_env test_env, int preempt_level);
    super.new(test_env);
    level = preempt_level;
    name = level == 4 ? "ctx_traffic_tri" : $sformatf("ctx_traffic_tri_level%0d", level);
  endfunction

  // AXI beats of a job alone, from the model's pass list
  function void alone_beats(rtm_job job, output longint read, output longint written);
    rtm_plan plan = new(env.stages, job, env.chain_w);
    read = 0;
    written = 0;
    if (!plan.from_model(0)) begin
      rtm_report::fail($sformatf("%s: model pass list", job.describe()));
      return;
    end
    foreach (plan.passes[i]) begin
      read += plan.passes[i].rd_beats;
      written += plan.passes[i].wr_beats;
    end
  endfunction

  // The default three-frame job of the requirements at 1920x1080
  function rtm_job full_size_job();
    rtm_job job;
    bit [31:0] in_base = env.alloc(rtm_luma_stride(1920) * 1080);
    job = env.new_job("default three-frame, 1920x1080", 1920, 1080, 4, in_base,
                      rtm_luma_stride(1920), env.alloc(rtm_pyramid_bytes(1920, 1080, 4)));
    job.prev2_base = env.alloc(rtm_pyramid_bytes(1920, 1080, 4));
    job.three_frame = 1;
    job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    job.caps = '{8'd4, 8'd8, 8'd16, 8'd16};
    job.flow_stride = rtm_flow_stride(960);
    job.conf_stride = 960;
    return job;
  endfunction

  function longint segment_bytes(rtm_job job, int seg);
    if (seg % 2 == 0) return rtm_image_block_bytes(job.width, job.height, seg / 2);
    return rtm_image_flow_bytes(job.width, job.height, seg / 2);
  endfunction

  virtual task run();
    rtm_job low, first, second, full;
    rtm_ctx_batch batches[$];
    bit [RTM_CMPL_W-1:0] record;
    int expected[int];
    longint read_beats, write_beats, full_read, full_write;
    longint copy_read = 0, copy_write = 0, projected;
    longint record_read, record_write;
    int delay;

    busy_memory();
    start_watching();
    set_mode(RTM_SCHED_CTX1_HIGH);

    // Three passes at the level of the preemptions, one elsewhere
    low = tex_job($sformatf("three-frame low, preempted at level %0d", level), 128, 96, 4, 1, 1);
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

    phase("two preemptions with the same image, one low pass between");
    check_low_job(0, low, record, batches);
    expected[2*level] = segment_beats(low, 2 * level);
    if (level < 4) expected[2*level+3] = segment_beats(low, 2 * level + 3);
    rtm_report::check(batches.size() == 2,
                      $sformatf("%s: preempted twice (%0d)", low.describe(), batches.size()));
    foreach (batches[k]) begin
      rtm_report::check(same_image(batches[k].spill, expected),
                        $sformatf("%s: SPILL %0d moves %s, expected %s", low.describe(), k + 1,
                                  image_text(batches[k].spill), image_text(expected)));
      foreach (batches[k].spill[seg]) copy_write += 32 * batches[k].spill[seg];
      foreach (batches[k].restore[seg]) copy_read += 32 * batches[k].restore[seg];
    end

    phase("traffic against the model and 60 MB");
    alone_beats(low, read_beats, write_beats);
    record_read = field(record, RTM_CMPL_RD_BYTES_LSB);
    record_write = field(record, RTM_CMPL_WR_BYTES_LSB);
    rtm_report::check(record_read == 32 * read_beats + copy_read,
                      $sformatf("%s: CQ_RD_BYTES %0d is the job alone (%0d) plus its RESTOREs (%0d)",
                                low.describe(), record_read, 32 * read_beats, copy_read));
    rtm_report::check(record_write <= 32 * write_beats + copy_write &&
                      record_write >= copy_write,
                      $sformatf("%s: CQ_WR_BYTES %0d within the job alone (at most %0d) plus its SPILLs (%0d)",
                                low.describe(), record_write, 32 * write_beats, copy_write));

    // Project the same copies onto the default three-frame job at full size
    full = full_size_job();
    alone_beats(full, full_read, full_write);
    projected = 32 * (full_read + full_write);
    foreach (batches[k]) begin
      foreach (batches[k].spill[seg]) projected += segment_bytes(full, seg);
      foreach (batches[k].restore[seg]) projected += segment_bytes(full, seg);
    end
    rtm_report::note($sformatf("%s: full-size default three-frame job alone %0d bytes, with these copies %0d bytes",
                               name, 32 * (full_read + full_write), projected));
    rtm_report::check(projected <= TrafficLimit,
                      $sformatf("%s: the copies of two preemptions at level %0d keep a default three-frame job at 1920x1080 within 60 MB (%0d bytes)",
                                name, level, projected));
  endtask
endclass
