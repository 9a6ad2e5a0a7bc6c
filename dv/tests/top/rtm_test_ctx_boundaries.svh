// A low job preempted at every pass boundary against the same job alone

class rtm_test_ctx_boundaries extends rtm_test_ctx;
  localparam int Attempts = 5;

  // Picture of both jobs
  int width = 128;
  int height = 96;

  // Preemptions that matched a boundary, by what the model found there
  int unsigned kinds_hit[string];

  function new(rtm_env test_env, int picture_width = 128);
    super.new(test_env);
    width = picture_width;
    name = width == 128 ? "ctx_preempt_boundaries" : "pair_preempt_boundaries";
    job_timeout = 600_000;
  endfunction

  function bit striped_build();
    return rtm_level_width(width, 1) > env.stripe_w;
  endfunction

  // Name of a boundary for the summary: the pass before it and the image
  function string boundary_name(rtm_scoreboard::spill_t spill);
    string text = rtm_plan::kind_name(spill.kind);
    if (env.stripe_w > 0 && spill.level >= 1 && rtm_level_width(width, spill.level) > env.stripe_w)
      text = {text, " striped"};
    case (spill.segments)
      0: text = {text, ", no image"};
      1, 2: text = {text, ", block"};
      4, 8: text = {text, ", flow"};
      default: text = {text, ", block and flow"};
    endcase
    return text;
  endfunction

  // Record fields of a preempted run against the run alone: the bytes that
  // every SPILL wrote count in CQ_WR_BYTES, and its whole live image, which
  // RESTORE reads back, in CQ_RD_BYTES
  function void compare_records(bit [RTM_CMPL_W-1:0] alone, bit [RTM_CMPL_W-1:0] seen,
                                int low, string what);
    longint image = 0;
    longint written = 0;
    foreach (env.sbs[low].last_spills[k]) begin
      image += env.sbs[low].last_spills[k].bytes;
      written += env.sbs[low].last_spills[k].written;
    end
    rtm_report::check(seen[RTM_CMPL_STATUS_LSB+:32] == alone[RTM_CMPL_STATUS_LSB+:32] &&
                      seen[RTM_CMPL_PASSES_LSB+:32] == alone[RTM_CMPL_PASSES_LSB+:32] &&
                      seen[RTM_CMPL_CLAMPED_LSB+:32] == alone[RTM_CMPL_CLAMPED_LSB+:32],
                      $sformatf("%s: CQ_STATUS 0x%08h, CQ_PASSES 0x%08h, CQ_CLAMPED %0d as alone (0x%08h, 0x%08h, %0d)",
                                what, seen[RTM_CMPL_STATUS_LSB+:32], seen[RTM_CMPL_PASSES_LSB+:32],
                                seen[RTM_CMPL_CLAMPED_LSB+:32], alone[RTM_CMPL_STATUS_LSB+:32],
                                alone[RTM_CMPL_PASSES_LSB+:32], alone[RTM_CMPL_CLAMPED_LSB+:32]));
    rtm_report::check(longint'(seen[RTM_CMPL_RD_BYTES_LSB+:32]) ==
                      longint'(alone[RTM_CMPL_RD_BYTES_LSB+:32]) + image &&
                      longint'(seen[RTM_CMPL_WR_BYTES_LSB+:32]) ==
                      longint'(alone[RTM_CMPL_WR_BYTES_LSB+:32]) + written,
                      $sformatf("%s: CQ_RD_BYTES %0d and CQ_WR_BYTES %0d are the run alone's %0d and %0d plus %0d bytes of RESTORE and %0d of SPILL",
                                what, seen[RTM_CMPL_RD_BYTES_LSB+:32],
                                seen[RTM_CMPL_WR_BYTES_LSB+:32], alone[RTM_CMPL_RD_BYTES_LSB+:32],
                                alone[RTM_CMPL_WR_BYTES_LSB+:32], image, written));
    rtm_report::check(seen[RTM_CMPL_PREEMPTS_LSB+:32] == 1 && alone[RTM_CMPL_PREEMPTS_LSB+:32] == 0 &&
                      alone[RTM_CMPL_PREEMPT_CYCLES_LSB+:32] == 0,
                      $sformatf("%s: CQ_PREEMPTS %0d, alone %0d with %0d cycles preempted", what,
                                seen[RTM_CMPL_PREEMPTS_LSB+:32], alone[RTM_CMPL_PREEMPTS_LSB+:32],
                                alone[RTM_CMPL_PREEMPT_CYCLES_LSB+:32]));
  endfunction

  // Push the high job `at` cycles after the low job started. Returns the
  // index of the low job's pass before the preemption, -1 without one.
  task run_once(rtm_job low_job, rtm_job high_job, int low, longint at,
                bit [RTM_CMPL_W-1:0] alone, string what, output int hit);
    int high = 1 - low;
    longint start;
    rtm_job low_run = again(low_job);
    rtm_job high_run = again(high_job);
    hit = -1;
    high_run.write_registers(env.apb, high);
    env.submit(low_run, 0, low);
    wait_taken(low, 20_000, low_run.describe());
    if (!env.sbs[low].in_progress()) return;
    start = env.sbs[low].running[0].start;
    while (env.sb.now < start + at) env.wait_cycles(1);
    phase($sformatf("%s: high job pushed %0d cycles into the low job", what, env.sb.now - start));
    env.push(high_run, 0, high);
    env.expect_record(high_run, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout, high);
    env.expect_record(low_run, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout, low);
    if (env.sbs[low].last_preemptions == 0) begin
      phase($sformatf("%s: the low job ended before the push took effect", what));
      return;
    end
    rtm_report::check(env.sbs[high].last_record_at < env.sbs[low].last_record_at,
                      $sformatf("%s: the high job's record at cycle %0d precedes the low job's at %0d",
                                what, env.sbs[high].last_record_at, env.sbs[low].last_record_at));
    compare_records(alone, env.sbs[low].last_record, low, what);
    foreach (env.sbs[low].last_spills[k]) begin
      rtm_scoreboard::spill_t spill = env.sbs[low].last_spills[k];
      if (spill.kept) continue;
      hit = spill.boundary;
      if (hit >= 0) kinds_hit[boundary_name(spill)]++;
      break;
    end
  endtask

  // Every boundary of one low job, in one frame mode, with the other context high
  task sweep(bit three_frame, int low);
    int high = 1 - low;
    bit [7:0] low_caps[4];
    bit [7:0] high_caps[4] = '{8'd1, 8'd1, 8'd1, 8'd1};
    rtm_job low_job, high_job;
    rtm_plan plan;
    bit [RTM_CMPL_W-1:0] alone;
    string mode = three_frame ? "three-frame" : "two-frame";

    // Level 1 striped where the build stripes it, else every pass kind
    if (striped_build()) low_caps = '{8'd2, 8'd1, 8'd1, 8'd1};
    else low_caps = '{8'd1, 8'd0, 8'd1, 8'd3};
    low_job = tex_job($sformatf("%s low", mode), width, height, 4, three_frame, low_caps);
    high_job = tex_job("high", width, height, 4, 0, high_caps);
    env.write_sched(high_mode(high));

    // The low job alone gives the reference record and its pass times
    phase($sformatf("%s low job alone on context %0d, context %0d high", mode, low, high));
    run_job_on(low_job, low);
    alone = env.sbs[low].last_record;
    plan = env.sbs[low].last_plan;
    if (plan == null || plan.job.tag != low_job.tag) begin
      rtm_report::fail($sformatf("%s: no pass times of the low job alone", mode));
      return;
    end
    phase($sformatf("%s: passes %s", mode, plan.describe()));

    // Aim the push at the middle of each pass, then halve the window
    for (int b = 0; b + 1 < plan.passes.size(); b++) begin
      rtm_pass_t pass = plan.passes[b];
      longint low_at = pass.start_low;
      longint high_at = pass.end_high;
      longint at = pass.end_low > pass.start_high ? (pass.start_high + pass.end_low) / 2 :
          (low_at + high_at) / 2;
      int hit = -1;
      string what;
      for (int attempt = 1; attempt <= Attempts; attempt++) begin
        what = $sformatf("%s, after pass %0d (%s%0d), attempt %0d", mode, b,
                         rtm_plan::kind_name(pass.kind), pass.level, attempt);
        run_once(low_job, high_job, low, at, alone, what, hit);
        if (hit == b) break;
        if (hit < 0 || hit > b) high_at = at;
        else low_at = at;
        at = (low_at + high_at) / 2;
      end
      rtm_report::check(hit == b, $sformatf("%s: preempted after pass %0d (%s%0d) within %0d attempts, last at pass %0d",
                                            mode, b, rtm_plan::kind_name(pass.kind), pass.level,
                                            Attempts, hit));
    end
    env.write_sched(RTM_SCHED_EQUAL);
  endtask

  task run_job_on(rtm_job job, int ctx);
    env.submit(job, 0, ctx);
    env.expect_record(job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout, ctx);
  endtask

  virtual task run();
    string required[$];
    steady_memory();
    if (!env.spad_en || !rtm_spad_fits(width, height, env.spad_kib))
      phase("the build keeps no scratchpad image of this job, so every SPILL is empty");
    sweep(0, 0);
    if (env.tri_en) sweep(1, 1);
    else phase("three-frame mode is not in this build, so it is left out");

    foreach (kinds_hit[name]) phase($sformatf("boundary %s: %0d preemptions", name, kinds_hit[name]));
    if (striped_build()) begin
      required = '{"PYR, no image", "GRAD striped, no image", "SOLVE striped, no image"};
    end else if (env.spad_en) begin
      required = '{"PYR, no image", "SOLVE0, block", "SOLVE, block", "FINAL, flow",
                   "SOLVE0, block and flow", "PROP, flow", "ZERO, no image", "SOLVE0, no image"};
    end
    foreach (required[i])
      rtm_report::check(kinds_hit.exists(required[i]),
                        $sformatf("a preemption after %s was seen", required[i]));
  endtask
endclass
