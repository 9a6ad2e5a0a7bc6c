// Every pass of the smallest and odd sizes against its nominal length

class rtm_test_pass_lengths extends rtm_test_directed;
  typedef struct {
    int width;
    int height;
    int levels;
    bit three_frame;
  } shape_t;

  int unsigned passes_timed = 0;
  int unsigned kinds_timed[7];
  longint      least_margin[7];
  int unsigned within_gap = 0;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "pass_lengths";
    foreach (least_margin[i]) least_margin[i] = 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // The memory model of the interface specification (section Deadline)
  function void required_memory();
    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
  endfunction

  function bit striped_build();
    return env.stripe_w <= 96;
  endfunction

  // Sizes of the sweep, each with its levels and mode. The striped builds run
  // narrow striped sizes, and the others the smallest legal sizes.
  function void shapes(ref shape_t list[$]);
    list.delete();
    if (striped_build() && env.chains == 2) begin
      list.push_back('{400, 40, 2, 0});
      list.push_back('{328, 40, 2, 1});
      list.push_back('{400, 40, 1, 1});
      list.push_back('{328, 40, 2, 0});
      // A striped level taller than the rows the warp cache loads before its first pixel
      list.push_back('{600, 100, 1, 1});
      return;
    end
    if (striped_build()) begin
      list.push_back('{81, 7, 1, 0});
      list.push_back('{97, 13, 2, 1});
      list.push_back('{163, 25, 2, 0});
      list.push_back('{163, 25, 2, 1});
      list.push_back('{81, 100, 2, 1});
      return;
    end
    list.push_back('{7, 7, 1, 0});
    list.push_back('{8, 7, 1, 1});
    list.push_back('{7, 12, 1, 0});
    list.push_back('{11, 9, 1, 1});
    list.push_back('{40, 7, 1, 0});
    list.push_back('{7, 40, 1, 1});
    list.push_back('{13, 13, 2, 0});
    list.push_back('{13, 13, 1, 1});
    list.push_back('{16, 14, 2, 1});
    list.push_back('{17, 15, 2, 0});
    list.push_back('{19, 20, 2, 1});
    list.push_back('{20, 13, 1, 0});
    list.push_back('{25, 25, 3, 0});
    list.push_back('{25, 25, 3, 1});
    list.push_back('{27, 29, 2, 0});
    list.push_back('{31, 26, 3, 1});
    list.push_back('{49, 49, 4, 0});
    list.push_back('{49, 49, 4, 1});
    list.push_back('{51, 55, 4, 1});
    list.push_back('{55, 50, 3, 0});
    list.push_back('{101, 75, 3, 1});
    list.push_back('{13, 200, 2, 0});
    list.push_back('{13, 200, 2, 1});
    list.push_back('{61, 120, 2, 1});

    // Split levels whose chains take ranges of unequal width
    if (env.chains == 2) begin
      list.push_back('{200, 96, 2, 0});
      list.push_back('{330, 96, 3, 1});
      list.push_back('{600, 100, 2, 0});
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
      rtm_report::check(length <= pass.nominal,
                        $sformatf("%s: length up to %0d within the nominal %0d", what, length,
                                  pass.nominal));
      if (period > pass.nominal && plan.length_low(i) <= pass.nominal) within_gap++;
      rtm_report::check(period <= pass.nominal,
                        $sformatf("%s: launch to the next launch up to %0d within the nominal %0d",
                                  what, period, pass.nominal));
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

  virtual task run();
    shape_t list[$];
    required_memory();
    rtm_report::check(!env.spad_en || striped_build(),
                      "build without the scratchpad or with levels 1 and 2 only, so that every pass is seen at the port");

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
      string mode = "two frames";
      if (list[i].three_frame) mode = "three frames";
      phase($sformatf("%0dx%0d, %0d levels, %s", list[i].width, list[i].height, list[i].levels,
                      mode));
      job = case_job($sformatf("sweep %0d", i), "dtex", list[i].width, list[i].height,
                     list[i].levels, 1, list[i].three_frame);
      pick_caps(job, i);
      run_job(job);
      check_passes(job);
    end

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
