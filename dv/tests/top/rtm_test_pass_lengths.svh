// Every pass of the smallest and odd sizes against its nominal length

class rtm_test_pass_lengths extends rtm_test_directed;
  // Caps are drawn by pick_caps unless fixed. A shape with budgets runs
  // again under budgets at the need of the deadline rule.
  typedef struct {
    int       width;
    int       height;
    int       levels;
    bit       three_frame;
    bit       fixed;
    bit [7:0] caps[4];
    bit       budgets;
  } shape_t;

  int unsigned passes_timed = 0;
  int unsigned kinds_timed[7];
  longint      least_margin[7];
  int unsigned within_gap = 0;
  localparam longint NeedMargin = 400;
  int unsigned budget_jobs = 0;
  int unsigned refused_at_target = 0;
  int unsigned launched_target = 0;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "pass_lengths";
    foreach (least_margin[i]) least_margin[i] = 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  function shape_t drawn(int width, int height, int levels, bit three_frame);
    shape_t shape;
    shape.width = width;
    shape.height = height;
    shape.levels = levels;
    shape.three_frame = three_frame;
    shape.fixed = 0;
    foreach (shape.caps[l]) shape.caps[l] = 0;
    shape.budgets = 0;
    return shape;
  endfunction

  function shape_t capped(int width, int height, int levels, bit three_frame, int cap1, int cap2,
                          bit budgets);
    shape_t shape = drawn(width, height, levels, three_frame);
    shape.fixed = 1;
    shape.caps[0] = 8'(cap1);
    shape.caps[1] = 8'(cap2);
    shape.budgets = budgets;
    return shape;
  endfunction

  function string build_name();
    string chains = env.chains == 1 ? "one chain" : $sformatf("%0d chains", env.chains);
    return $sformatf("%s of %0d stages, CHAIN_W %0d, LINE_W %0d", chains, env.stages,
                     env.chain_w, env.line_w);
  endfunction

  // Required memory model (interface chapter, section AXI manager port)
  function void required_memory();
    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
  endfunction

  function bit striped_build();
    return env.stripe_w <= 96;
  endfunction

  // Sizes of the sweep, each with its levels and mode. The striped builds run
  // narrow striped sizes, and the others the smallest legal sizes. Builds of
  // 240-pixel lines run the widest inputs, whose level 1 of 239 or 240 by 5
  // or 7 pixels waits for every row in the warp cache and, when striped, has
  // the most stripes.
  function void shapes(ref shape_t list[$]);
    list.delete();
    if (env.line_w <= 240 && striped_build()) begin
      list.push_back(capped(480, 14, 2, 0, 2, 1, 1));
      list.push_back(capped(477, 9, 1, 0, 2, 0, 1));
      list.push_back(capped(479, 14, 2, 1, 2, 0, 0));
      return;
    end
    if (env.line_w <= 240) begin
      list.push_back(capped(477, 9, 1, 0, 2, 0, 1));
      list.push_back(capped(480, 10, 1, 0, 2, 0, 0));
      list.push_back(capped(478, 10, 1, 0, 3, 0, 1));
      list.push_back(capped(479, 9, 1, 1, 1, 0, 0));
      list.push_back(capped(480, 9, 1, 1, 0, 0, 0));
      return;
    end
    if (striped_build() && env.chains == 2) begin
      list.push_back(drawn(400, 40, 2, 0));
      list.push_back(drawn(328, 40, 2, 1));
      list.push_back(drawn(400, 40, 1, 1));
      list.push_back(drawn(328, 40, 2, 0));
      // A striped level taller than the rows the warp cache loads before its first pixel
      list.push_back(drawn(600, 100, 1, 1));
      return;
    end
    if (striped_build()) begin
      list.push_back(drawn(81, 7, 1, 0));
      list.push_back(drawn(97, 13, 2, 1));
      list.push_back(drawn(163, 25, 2, 0));
      list.push_back(drawn(163, 25, 2, 1));
      list.push_back(drawn(81, 100, 2, 1));
      // A level of 239 x 5 in 10 stripes
      list.push_back(capped(477, 9, 1, 0, 2, 0, 1));
      return;
    end
    list.push_back(drawn(7, 7, 1, 0));
    list.push_back(drawn(8, 7, 1, 1));
    list.push_back(drawn(7, 12, 1, 0));
    list.push_back(drawn(11, 9, 1, 1));
    list.push_back(drawn(40, 7, 1, 0));
    list.push_back(drawn(7, 40, 1, 1));
    list.push_back(drawn(13, 13, 2, 0));
    list.push_back(drawn(13, 13, 1, 1));
    list.push_back(drawn(16, 14, 2, 1));
    list.push_back(drawn(17, 15, 2, 0));
    list.push_back(drawn(19, 20, 2, 1));
    list.push_back(drawn(20, 13, 1, 0));
    list.push_back(drawn(25, 25, 3, 0));
    list.push_back(drawn(25, 25, 3, 1));
    list.push_back(drawn(27, 29, 2, 0));
    list.push_back(drawn(31, 26, 3, 1));
    list.push_back(drawn(49, 49, 4, 0));
    list.push_back(drawn(49, 49, 4, 1));
    list.push_back(drawn(51, 55, 4, 1));
    list.push_back(drawn(55, 50, 3, 0));
    list.push_back(drawn(101, 75, 3, 1));
    list.push_back(drawn(13, 200, 2, 0));
    list.push_back(drawn(13, 200, 2, 1));
    list.push_back(drawn(61, 120, 2, 1));

    // Split levels whose chains take ranges of unequal width, and a split
    // SOLVE0 at 300 x 50 that waits for 34 cache rows
    if (env.chains == 2) begin
      list.push_back(drawn(200, 96, 2, 0));
      list.push_back(drawn(330, 96, 3, 1));
      list.push_back(drawn(600, 100, 2, 0));
      list.push_back(capped(600, 100, 1, 0, 3, 0, 1));
    end
  endfunction

  // Caps that give SOLVE0, SOLVE and FINAL at one level, SOLVE0 and PROP at
  // another, ZERO at a third, turning from job to job
  function void pick_caps(rtm_job job, int turn);
    int patterns[4] = '{3, 1, 0, 2};
    for (int l = 1; l <= 4; l++) job.caps[l-1] = 8'(patterns[(turn + l) % 4]);
  endfunction

  // Each pass of the last job: its length from launch to the last write
  // response, and from launch to the next launch, both at most its nominal length
  function void check_passes(rtm_job job);
    rtm_plan plan = env.sb.last_plan;
    longint job_end = env.sb.last_job_cycles;
    if (plan == null || plan.job.tag != job.tag) begin
      rtm_report::fail($sformatf("%s: no pass times", job.describe()));
      return;
    end
    foreach (plan.passes[i]) begin
      rtm_pass_t pass = plan.passes[i];
      longint next = i + 1 < plan.passes.size() ? plan.passes[i+1].start_high : job_end;
      longint period = next - pass.start_low;
      longint length = plan.length_high(i);
      string what = $sformatf("%s: %s%0d, launch %0d to %0d, last response %0d, next launch by %0d",
                              job.describe(), rtm_plan::kind_name(pass.kind), pass.level,
                              pass.start_low, pass.start_high, pass.end_high, next);
      rtm_report::check(pass.first_request >= 0 && pass.last_response >= 0,
                        $sformatf("%s: requests and responses seen at the port", what));
      rtm_report::note($sformatf("%s: length up to %0d, to the next launch up to %0d, nominal %0d",
                                 what, length, period, pass.nominal));
      if (pass.kind == RTM_PASS_PYR)
        rtm_report::note($sformatf("PYR %0dx%0d on %s: first request %0d cycles after job start, length up to %0d, to the next launch up to %0d, nominal %0d",
                                   job.width, job.height, build_name(), pass.first_request, length,
                                   period, pass.nominal));
      rtm_report::check(length <= pass.nominal,
                        $sformatf("%s: length up to %0d within the nominal %0d", what, length,
                                  pass.nominal));
      rtm_report::check(period <= pass.nominal,
                        $sformatf("%s: launch to the next launch up to %0d within the nominal %0d",
                                  what, period, pass.nominal));
      if (period > pass.nominal && plan.length_low(i) <= pass.nominal) within_gap++;
      passes_timed++;
      kinds_timed[pass.kind]++;
      if (pass.nominal - period < least_margin[pass.kind])
        least_margin[pass.kind] = pass.nominal - period;
    end
  endfunction

  // A sequence start runs PYR alone, here on a frame of zeros
  task run_pyramid(int width, int height, int levels);
    bit [31:0] in_stride = rtm_luma_stride(width);
    bit [31:0] in_base = env.alloc(in_stride * height);
    rtm_job job = env.new_job($sformatf("PYR %0dx%0d", width, height), width, height, levels,
                              in_base, in_stride, 0);
    job.flags = 2'b1 << RTM_FLAG_SEQ_START;
    phase($sformatf("PYR alone, %0dx%0d, %0d levels", width, height, levels));
    run_job(job);
    check_passes(job);
  endtask

  // Run and time one job of a shape, with a budget of 0 for none
  task run_shape(shape_t shape, int index, longint budget, output rtm_job job);
    rtm_report::check(!env.spad_en || shape.levels <= 2,
                      $sformatf("%0dx%0d, %0d levels: no level in the scratchpad, so that every pass is seen at the port",
                                shape.width, shape.height, shape.levels));
    job = case_job($sformatf("sweep %0d", index), "dtex", shape.width, shape.height, shape.levels,
                   1, shape.three_frame);
    if (shape.fixed) job.caps = shape.caps;
    else pick_caps(job, index);
    job.budget = 32'(budget);
    phase($sformatf("%0dx%0d, %0d levels, caps %0d/%0d, %s, budget %0d", shape.width,
                    shape.height, shape.levels, job.caps[0], job.caps[1],
                    shape.three_frame ? "three frames" : "two frames", budget));
    run_job(job);
    check_passes(job);
  endtask

  // Budgets at the need of the deadline rule before the first SOLVE0 and
  // the first SOLVE of each level, from the launch times of the run without
  // a budget. NeedMargin cycles below the need the check must refuse, and
  // above it the pass must launch. The margin covers the spread of the
  // launch between runs. The scoreboard decides every check from the times
  // of its own run.
  task run_budgets(shape_t shape, int index, rtm_plan timed);
    bit first[int];
    foreach (timed.passes[i]) begin
      rtm_pass_t pass = timed.passes[i];
      int key = 8 * pass.level + pass.kind;
      longint need;
      if (!pass.checked || !(pass.kind inside {RTM_PASS_SOLVE0, RTM_PASS_SOLVE}) ||
          first.exists(key))
        continue;
      first[key] = 1;
      need = pass.start_high + pass.nominal + timed.writeout_after(pass.kind, pass.level);
      rtm_report::note($sformatf("%0dx%0d: %s%0d launched by cycle %0d, nominal %0d, write-out %0d, need %0d",
                                 shape.width, shape.height, rtm_plan::kind_name(pass.kind),
                                 pass.level, pass.start_high, pass.nominal,
                                 timed.writeout_after(pass.kind, pass.level), need));
      for (int side = -1; side <= 1; side += 2) begin
        rtm_job job;
        rtm_plan plan;
        bit [31:0] status;
        run_shape(shape, index, need + side * NeedMargin, job);
        plan = env.sb.last_plan;
        status = last_status();
        budget_jobs++;
        if (plan != null && plan.job.tag == job.tag) begin
          if (side < 0 && plan.deadline && plan.write_out == i) refused_at_target++;
          if (side > 0 && !(plan.deadline && plan.write_out <= i)) launched_target++;
        end
        rtm_report::note($sformatf("%s: %0d cycles, DEADLINE %0b at level %0d after %0d passes",
                                   job.describe(), last_cycles(), status[RTM_CQS_DEADLINE],
                                   status[RTM_CQS_DL_LEVEL_LSB+:3],
                                   status[RTM_CQS_DL_PASS_LSB+:8]));
      end
    end
  endtask

  virtual task run();
    shape_t list[$];
    required_memory();

    // Budgets apply the deadline rule at every check, and on this memory
    // the deadline bound on the job as well
    env.sb.memory_nominal = 1;

    // PYR alone on the widest pictures, short and tall, and on a narrow tall
    // one, where it has the least room under its nominal length
    if (!striped_build()) begin
      run_pyramid(2 * env.line_w, 7, 1);
      run_pyramid(2 * env.line_w, 120, 4);
      run_pyramid(7, 256, 1);
    end
    shapes(list);
    foreach (list[i]) begin
      rtm_job job;
      run_shape(list[i], i, 0, job);
      if (list[i].budgets && env.sb.last_plan != null && env.sb.last_plan.job.tag == job.tag)
        run_budgets(list[i], i, env.sb.last_plan);
    end
    if (budget_jobs > 0)
      rtm_report::check(refused_at_target > 0 && launched_target > 0,
                        $sformatf("of %0d budget jobs, %0d refused at the check below its need and %0d launched the pass above it",
                                  budget_jobs, refused_at_target, launched_target));

    // Every pass kind of the build was timed
    foreach (kinds_timed[kind]) begin
      bit needed = striped_build() ? kind inside {RTM_PASS_PYR, RTM_PASS_GRAD, RTM_PASS_SOLVE,
                                                  RTM_PASS_PROP, RTM_PASS_ZERO} :
          kind != RTM_PASS_GRAD;
      if (kinds_timed[kind] > 0)
        rtm_report::note($sformatf("%s: %0d passes, least room to the nominal length %0d cycles",
                                   rtm_plan::kind_name(kind), kinds_timed[kind],
                                   least_margin[kind]));
      if (needed)
        rtm_report::check(kinds_timed[kind] > 0,
                          $sformatf("%s passes timed (%0d)", rtm_plan::kind_name(kind),
                                    kinds_timed[kind]));
    end
    phase($sformatf("%0d passes timed", passes_timed));
  endtask
endclass
