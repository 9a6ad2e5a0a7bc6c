// Directed runs for the cover points that random jobs miss

// An error response on every AXI channel, one job each
class rtm_test_cover_axi_errors extends rtm_test_record_base;
  localparam int Width = 64;
  localparam int Height = 48;
  localparam int Levels = 2;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "cover_axi_errors";
  endfunction

  // A job that moves data on every channel: three-frame mode for RD2, two
  // levels for RD3, and a FINAL pass at level 1 for RD4, RD5, WR2 and WR3.
  // A two-chain build also gets an error on WR4.
  function rtm_job every_channel_job(string label);
    rtm_job job;
    if (env.tri_en) begin
      job = preloaded_job(label, Width, Height, Levels, 2, 2);
      job.three_frame = 1;
      job.prev2_base = preloaded_pyramid(Width, Height, Levels, 0);
    end else begin
      job = preloaded_job(label, Width, Height, Levels, 2);
    end
    return job;
  endfunction

  task error_on(int channel, int unsigned skip, bit [1:0] resp);
    rtm_job job = every_channel_job($sformatf("error on channel %0d", channel));
    int code = channel <= RTM_CH_RD5 ? RTM_ERR_AXI_READ : RTM_ERR_AXI_WRITE;
    bit [31:0] status;

    // WR4 writes only in a split SOLVE, which a cap of 3 puts between SOLVE0 and FINAL
    if (channel == RTM_CH_WR4) job.caps = '{8'd3, 8'd3, 8'd1, 8'd1};

    phase($sformatf("response %0d on burst %0d of channel %0d", resp, skip + 1, channel));
    env.mem.arm_error(channel, skip, resp);
    env.submit(job);
    env.expect_record(job, RTM_OUT_ERROR, code, job_timeout);
    env.mem.disarm_error();
    rtm_report::check(env.mem.err_fired,
                      $sformatf("%s: the armed burst was issued", job.describe()));

    // Held error, halt and interrupt, then the clear
    wait_idle(20_000, job.name);
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_HALTED] && !status[RTM_STATUS_BUSY],
                      $sformatf("%s: halted (STATUS 0x%08h)", job.name, status));
    env.apb.read_check(RTM_REG_ERR_STATUS,
                       (32'd1 << RTM_ERR_VALID_BIT) | (32'(channel) << RTM_ERR_CHANNEL_LSB) |
                           (32'(resp) << RTM_ERR_RESP_LSB) | 32'(code),
                       {job.name, ": ERR_STATUS"});
    env.apb.read_check(RTM_REG_ERR_ADDR, env.mem.err_fired_addr, {job.name, ": ERR_ADDR"});
    env.apb.read_check(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_ERROR, {job.name, ": IRQ_RAW.ERROR"},
                       32'd1 << RTM_IRQ_ERROR);
    env.apb.write(RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
    env.apb.read_check(RTM_REG_ERR_STATUS, 0, {job.name, ": ERR_STATUS cleared"});
    env.read_status(status);
    rtm_report::check(!status[RTM_STATUS_HALTED],
                      $sformatf("%s: halt left (STATUS 0x%08h)", job.name, status));
    env.sb.cov.sample_axi_error(code, channel);
  endtask

  virtual task run();
    rtm_job after;

    busy_memory();
    for (int channel = 0; channel <= env.mem.last_write_channel(); channel++) begin
      if (channel == RTM_CH_RD2 && !env.tri_en) continue;
      if (channel == RTM_CH_WR3 && !env.post_en) continue;
      error_on(channel, $urandom_range(0, 3), $urandom_range(0, 1) ? 2'b10 : 2'b11);
    end

    phase("a job after the last error runs to done");
    after = every_channel_job("after the errors");
    run_job(after);
  endtask
endclass

// Deadline refusals at every pass of a job, found by a search over the budget
class rtm_test_cover_deadline extends rtm_test_record_base;
  localparam longint NoRefusal = 64'h7FFF_FFFF;

  typedef struct {
    longint budget;
    longint order;
  } sample_t;

  // Memory latency of every burst; slow enough that a pass outlasts its
  // nominal length, which a PROP refusal needs
  int unsigned latency = 800;

  // ZERO at level 2 of a 64 x 48 job has a nominal length of 1,984 cycles,
  // and its reads of F(3) and then its writes each wait one latency. 2,000
  // cycles make it outlast that length, which opens a window of budgets that
  // refuse ZERO at level 1.
  int unsigned zero_level1_latency = 2000;
  int unsigned run_limit = 40;
  int unsigned runs = 0;

  // Cap of every level: 3 for SOLVE0, SOLVE and FINAL, 1 for SOLVE0 and PROP,
  // 0 for ZERO
  int          cap;

  function new(rtm_env test_env, int level_cap);
    super.new(test_env);
    cap = level_cap;
    name = cap == 0 ? "cover_deadline_zero" : cap == 1 ? "cover_deadline_prop" : "cover_deadline_final";
  endfunction

  // Passes a level can refuse: ZERO alone, SOLVE0 and PROP, or every counted pass
  function int passes_per_level();
    return cap <= 1 ? cap + 1 : cap;
  endfunction

  // Position of the refused pass in the job: levels from the coarsest, passes
  // counted at the level
  function longint order_of(bit [RTM_CMPL_W-1:0] record, int levels);
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    if (!status[RTM_CQS_DEADLINE]) return NoRefusal;
    return longint'(levels - int'(status[RTM_CQS_DL_LEVEL_LSB+:3])) * 64 +
        longint'(status[RTM_CQS_DL_PASS_LSB+:8]);
  endfunction

  function int kind_at(int pass);
    if (cap == 0) return RTM_PASS_ZERO;
    if (pass == 0) return RTM_PASS_SOLVE0;
    if (cap == 1) return RTM_PASS_PROP;
    if (pass == cap - 1) return RTM_PASS_FINAL;
    return RTM_PASS_SOLVE;
  endfunction

  // Search the budgets that refuse each pass of the levels from top to bottom
  task search(int width, int height, int levels, int top, int bottom);
    bit [31:0] in_prev, stride_prev, in_cur, stride_cur, prev_pyr;
    sample_t samples[$];
    longint full_cycles;
    string shape = $sformatf("%0dx%0d, %0d levels, cap %0d", width, height, levels, cap);
    rtm_job job;
    int unsigned runs_before = runs;

    phase($sformatf("%s: refusals at levels %0d to %0d, memory latency %0d", shape, top, bottom,
                    latency));
    env.mem.lat_min = latency;
    env.mem.lat_max = latency;
    env.mem.stall_pct = 0;
    env.place_frame(width, height, 0, in_prev, stride_prev);
    env.place_frame(width, height, 1, in_cur, stride_cur);
    prev_pyr = env.alloc(rtm_pyramid_bytes(width, height, levels));
    env.preload_pyramid(in_prev, stride_prev, width, height, levels, prev_pyr);

    // Length of the whole job without a budget
    job = env.new_job({shape, " no budget"}, width, height, levels, in_cur, stride_cur, prev_pyr);
    job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    for (int l = 0; l < 4; l++) job.caps[l] = 8'(cap);
    run_job(job);
    full_cycles = longint'(env.sb.last_record[RTM_CMPL_CYCLES_LSB+:32]);
    rtm_report::check(order_of(env.sb.last_record, levels) == NoRefusal,
                      $sformatf("%s: no DEADLINE without a budget", job.describe()));
    samples.push_back('{0, -1});
    samples.push_back('{4 * full_cycles + 4 * (new_plan(job).job_nominal()), NoRefusal});

    for (int level = top; level >= bottom; level--) begin
      for (int pass = 0; pass < passes_per_level(); pass++) begin
        longint target = longint'(levels - level) * 64 + pass;
        longint found = -1;
        while (found < 0 && runs - runs_before < run_limit) begin
          longint low = 0, high = 0, budget, order;
          bit have_low = 0, have_high = 0;
          foreach (samples[i]) begin
            if (samples[i].order == target) found = samples[i].budget;
            if (samples[i].order < target && (!have_low || samples[i].budget > low)) begin
              low = samples[i].budget;
              have_low = 1;
            end
            if (samples[i].order > target && (!have_high || samples[i].budget < high)) begin
              high = samples[i].budget;
              have_high = 1;
            end
          end
          if (found >= 0 || high - low <= 1) break;

          budget = (low + high) / 2;
          job = env.new_job($sformatf("%s budget %0d", shape, budget), width, height, levels, in_cur,
                            stride_cur, prev_pyr);
          job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
          for (int l = 0; l < 4; l++) job.caps[l] = 8'(cap);
          job.budget = 32'(budget);
          run_job(job);
          runs++;
          order = order_of(env.sb.last_record, levels);
          if (order == NoRefusal)
            rtm_report::note($sformatf("%s: budget %0d refuses no pass", shape, budget));
          else
            rtm_report::note($sformatf("%s: budget %0d refuses pass %0d of level %0d", shape, budget,
                                       order % 64, levels - order / 64));
          samples.push_back('{budget, order});
        end
        rtm_report::check(found >= 0,
                          $sformatf("%s: a budget refuses %s at level %0d (pass %0d)", shape,
                                    rtm_plan::kind_name(kind_at(pass)), level, pass + 1));
      end
    end

    // A larger budget never refuses an earlier pass; memory timing is fixed,
    // so only a few cycles of read interleave may differ between runs
    foreach (samples[i])
      foreach (samples[j])
        if (samples[j].budget > samples[i].budget + 256 && samples[j].order < samples[i].order)
          rtm_report::fail($sformatf("%s: budget %0d refuses pass %0d of level %0d, budget %0d an earlier one",
                                     shape, samples[j].budget, samples[j].order % 64,
                                     levels - samples[j].order / 64, samples[i].budget));
  endtask

  function rtm_plan new_plan(rtm_job job);
    rtm_plan plan = new(env.stages, job);
    return plan;
  endfunction

  virtual task run();
    job_timeout = 1_000_000;

    // Levels 4 and 3 of a four-level job, then levels 2 and 1 of a smaller one.
    // A ZERO pass below the coarsest level is refused only when the pass
    // above it ran over its nominal length, which no budget can force. ZERO
    // is searched at the coarsest level of a four-, a three- and a two-level
    // job, and at level 1 of a three-level job on memory slow enough that
    // ZERO at level 2 overruns.
    if (cap == 0) begin
      search(128, 96, 4, 4, 4);
      search(128, 96, 3, 3, 3);
      search(64, 48, 2, 2, 2);
      latency = zero_level1_latency;
      search(64, 48, 3, 1, 1);
    end else begin
      search(128, 96, 4, 4, 3);
      search(64, 48, 2, 2, 1);
    end
    rtm_report::note($sformatf("%s: %0d budget runs", name, runs));
  endtask
endclass
