// Saved planes of a low job across two preemptions

class rtm_test_ctx_saved extends rtm_test_ctx_base;
  // Cycles kept clear of a bus event around a GSTATUS read, which spans its APB access
  localparam int ReadSlack = 8;

  // Runs of the low job spent aiming a push at one pass
  localparam int Attempts = 5;

  function new(rtm_env test_env, string test_name);
    super.new(test_env);
    name = test_name;
  endfunction

  // Every GSTATUS read that ended within [from, to] shows value under mask,
  // and at least one did
  function void check_status_window(string what, longint from, longint to, bit [31:0] mask,
                                    bit [31:0] value);
    int reads = 0;
    foreach (gstatus_samples[i]) begin
      gstatus_sample_t sample = gstatus_samples[i];
      if (sample.cycle < from || sample.cycle > to) continue;
      reads++;
      if ((sample.value & mask) != value) begin
        rtm_report::fail($sformatf("%s: GSTATUS 0x%08h at cycle %0d, expected 0x%08h under 0x%08h",
                                   what, sample.value, sample.cycle, value, mask));
        return;
      end
    end
    rtm_report::check(reads > 0, $sformatf("%s: %0d GSTATUS reads in cycles %0d to %0d agree", what,
                                           reads, from, to));
  endfunction

  // First request of a context outside its image area after a cycle, -1 if none
  function longint first_pass_request(int ctx, longint from);
    foreach (events[i])
      if (events[i].cycle > from && events[i].ctx == ctx && events[i].segment < 0 &&
          events[i].kind inside {CtxRead, CtxWrite})
        return events[i].cycle;
    return -1;
  endfunction

  // Push a high job during the RESTORE that follows the record of another
  task push_in_restore(int low, rtm_job earlier, rtm_job high);
    int delay;
    while (event_cycle(CtxRecord, 1 - low, earlier.tag) < 0) env.wait_cycles(4);
    wait_copy(low, 0, event_cycle(CtxRecord, 1 - low, earlier.tag), 40000,
              "RESTORE after the first preemption");
    delay = $urandom_range(0, 8);
    env.wait_cycles(delay);
    push_on(1 - low, high);
    rtm_report::note($sformatf("%s: second push %0d cycles into the RESTORE", name, delay));
  endtask

  // The boundaries of two preemptions, and the copies the rule gives there
  task check_two(rtm_job job, bit [RTM_CMPL_W-1:0] record, int first, int second,
                 ref rtm_ctx_batch batches[$], ref rtm_copy_set copies[$]);
    int boundaries[$];
    check_low_job(0, job, record, batches);
    rtm_report::check(batches.size() == 2,
                      $sformatf("%s: preempted twice (%0d)", job.describe(), batches.size()));
    boundaries = {first, second};
    check_planned_copies(0, job, record, boundaries, copies);
  endtask

  // Two preemptions at level 2: the second finds F(3) saved and runs no SPILL
  task saved_level2();
    rtm_job low, first, second;
    rtm_ctx_batch batches[$];
    rtm_copy_set copies[$];
    rtm_plan plan;
    bit [RTM_CMPL_W-1:0] record;
    bit [31:0] mask = (32'd1 << RTM_GSTATUS_RUN_CTX) | (32'd1 << RTM_GSTATUS_PREEMPTED_LSB) |
        (32'd1 << RTM_GSTATUS_SAVED_LSB);
    bit [31:0] preempted = mask;
    longint read, written, resumed, last;
    int solve0;

    phase("first high job after the low job's SOLVE0 at level 2");
    low = tex_job("low, preempted twice at level 2", 128, 96, 4, 1);
    low.caps[1] = 8'd3;
    image_job[0] = low;
    first = quick_job("high, after SOLVE0 at level 2");
    second = quick_job("high, pushed during the RESTORE of F(3)");
    program_on(1, first);
    submit_on(0, low);
    wait_solve0(0, low, 2, 80000);
    push_on(1, first);
    start_polling();
    program_on(1, second);

    phase("second high job pushed during the RESTORE, no SPILL expected before it");
    push_in_restore(0, first, second);
    expect_on(1, first, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(1, second, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(0, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    polling = 0;
    record = last_record_on(0);

    phase("copies and record against the rule");
    if (!model_alone(low, plan, read, written)) return;
    solve0 = pass_index(plan, RTM_PASS_SOLVE0, 2);
    check_two(low, record, solve0, solve0 + 1, batches, copies);
    rtm_report::check(copies.size() == 2 && copies[0].spill.size() == 1 &&
                      copies[0].spill[0].segment == 7 && copies[1].spill.size() == 0 &&
                      rtm_copy_set::total(copies[1].restore) ==
                      rtm_image_flow_bytes(low.width, low.height, 3),
                      $sformatf("%s: the rule gives F(3) out once and back twice", name));
    if (batches.size() != 2) return;

    // GSTATUS while the other context runs its job, and while the low job
    // runs the pass between the preemptions. The engine switches within a
    // few cycles of each boundary, too soon for a read of its own.
    phase("GSTATUS around the preemption without SPILL");
    resumed = first_pass_request(0, batches[0].restore_end);
    last = last_response(0, batches[1].first_take);
    rtm_report::note($sformatf("%s: SPILL ends at %0d, high job from %0d to %0d, RESTORE from %0d to %0d, low pass from %0d to %0d, high job from %0d to %0d, RESTORE from %0d",
                               name, batches[0].leave, batches[0].first_take, batches[0].last_record,
                               batches[0].back, batches[0].restore_end, resumed, last,
                               batches[1].first_take, batches[1].last_record, batches[1].back));
    rtm_report::check(resumed > batches[0].restore_end && last > resumed + 2 * ReadSlack,
                      $sformatf("%s: the low pass between the preemptions seen at the port", name));
    check_status_window("preempted after its SPILL", batches[0].first_take + ReadSlack,
                        batches[0].last_record - ReadSlack, mask, preempted);
    check_status_window("running the pass between the preemptions", resumed + ReadSlack,
                        last - ReadSlack, mask, 0);
    check_status_window("preempted with every plane saved", batches[1].first_take + ReadSlack,
                        batches[1].last_record - ReadSlack, mask, preempted);
  endtask

  // A preemption at level 4, then one at level 3, whose SPILL is whole
  task saved_new_level();
    rtm_job low, first, second;
    rtm_ctx_batch batches[$];
    rtm_copy_set copies[$];
    rtm_plan plan;
    bit [RTM_CMPL_W-1:0] record;
    longint read, written;

    phase("first high job after the low job's SOLVE0 at level 4");
    low = tex_job("low, preempted at level 4 and at level 3", 128, 96, 4, 1);
    low.caps[3] = 8'd3;
    low.caps[2] = 8'd3;
    image_job[0] = low;
    first = quick_job("high, after SOLVE0 at level 4");
    second = quick_job("high, after SOLVE0 at level 3");
    program_on(1, first);
    submit_on(0, low);
    wait_solve0(0, low, 4, 80000);
    push_on(1, first);
    program_on(1, second);

    phase("second high job after the low job's SOLVE0 at level 3");
    wait_solve0(0, low, 3, 200000);
    push_on(1, second);
    expect_on(1, first, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(1, second, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(0, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    record = last_record_on(0);

    phase("copies and record against the rule");
    if (!model_alone(low, plan, read, written)) return;
    check_two(low, record, pass_index(plan, RTM_PASS_SOLVE0, 4), pass_index(plan, RTM_PASS_SOLVE0, 3),
              batches, copies);
    rtm_report::check(copies.size() == 2 &&
                      rtm_copy_set::total(copies[0].spill) == rtm_image_block_bytes(low.width, low.height, 4) &&
                      rtm_copy_set::total(copies[1].spill) ==
                      rtm_image_block_bytes(low.width, low.height, 3) +
                      rtm_image_flow_bytes(low.width, low.height, 4),
                      $sformatf("%s: the rule gives A(4) whole, then A(3) and B(4) whole", name));
  endtask

  // A SPILL of B(4) at the end of level 4 leaves its flag set through level
  // 3, so a preemption after SOLVE0 at level 3 copies A(3) alone. The push
  // aims at the middle of FINAL at level 4 in the pass times of the job run
  // alone, and moves by halves until the preemption falls after it.
  task saved_level_start();
    rtm_job low, run, first, second;
    rtm_ctx_batch batches[$];
    rtm_copy_set copies[$];
    rtm_plan plan;
    rtm_pass_t pass;
    bit [RTM_CMPL_W-1:0] record;
    longint at, low_at, high_at, start;
    int final4;
    int hit = -1;

    phase("low job alone, for its pass times");
    steady_memory();
    env.mem.interleave_pct = 0;
    low = tex_job("low, preempted at the end of level 4 and after SOLVE0 at level 3", 128, 96, 4, 1);
    low.caps[3] = 8'd3;
    low.caps[2] = 8'd3;
    image_job[0] = low;
    submit_on(0, low);
    expect_on(0, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    plan = env.sbs[0].last_plan;
    if (plan == null || plan.job.tag != low.tag) begin
      rtm_report::fail($sformatf("%s: no pass times of the low job alone", name));
      return;
    end
    final4 = pass_index(plan, RTM_PASS_FINAL, 4);
    if (final4 < 0 || plan.passes[final4+1].kind != RTM_PASS_SOLVE0 ||
        plan.passes[final4+1].level != 3) begin
      rtm_report::fail($sformatf("%s: no FINAL at level 4 followed by SOLVE0 at level 3 in %s", name,
                                 plan.describe()));
      return;
    end
    pass = plan.passes[final4];
    low_at = pass.start_low;
    high_at = pass.end_high;
    at = pass.end_low > pass.start_high ? (pass.start_high + pass.end_low) / 2 : (low_at + high_at) / 2;

    for (int attempt = 1; attempt <= Attempts && hit != final4; attempt++) begin
      phase($sformatf("attempt %0d: first high job pushed %0d cycles into the low job", attempt, at));
      run = retag(low, $sformatf("%s, attempt %0d", low.name, attempt));
      image_job[0] = run;
      first = quick_job("high, at the end of level 4");
      second = quick_job("high, pushed during the RESTORE of B(4)");
      program_on(1, first);
      submit_on(0, run);
      while (!env.sbs[0].in_progress()) env.wait_cycles(1);
      start = env.sbs[0].running[0].start;
      while (env.sb.now < start + at) env.wait_cycles(1);
      push_on(1, first);
      program_on(1, second);
      push_in_restore(0, first, second);
      expect_on(1, first, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
      expect_on(1, second, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
      expect_on(0, run, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
      record = last_record_on(0);
      hit = -1;
      foreach (env.sbs[0].last_spills[k])
        if (!env.sbs[0].last_spills[k].kept) begin
          hit = env.sbs[0].last_spills[k].boundary;
          break;
        end
      rtm_report::note($sformatf("%s: attempt %0d preempted first after pass %0d, aimed at %0d", name,
                                 attempt, hit, final4));
      if (hit == final4) break;
      if (hit < 0 || hit > final4) high_at = at;
      else low_at = at;
      at = (low_at + high_at) / 2;
    end
    rtm_report::check(hit == final4,
                      $sformatf("%s: preempted after FINAL at level 4 within %0d attempts (last after pass %0d)",
                                name, Attempts, hit));
    if (hit != final4) return;

    phase("copies and record against the rule");
    check_two(run, record, final4, final4 + 1, batches, copies);
    rtm_report::check(copies.size() == 2 && copies[0].spill.size() == 1 &&
                      copies[0].spill[0].segment == 9 && copies[1].spill.size() == 1 &&
                      copies[1].spill[0].segment == 6 &&
                      copies[1].spill[0].bytes == rtm_image_block_bytes(run.width, run.height, 3),
                      $sformatf("%s: the rule gives B(4), then A(3) alone with B(4) saved", name));
  endtask

  // An abort of the low job after its first preemption; the next job of
  // the context spills its whole image first and du(3) alone second
  task saved_abort();
    rtm_job low, next, first, second, third;
    rtm_ctx_batch batches[$];
    rtm_copy_set copies[$];
    rtm_plan plan;
    bit [RTM_CMPL_W-1:0] record;
    bit [31:0] gstatus_word;
    longint read, written, restore_at;
    int solve0;
    int delay;

    phase("low job preempted after SOLVE0 at level 3");
    low = tex_job("low, aborted after its first preemption", 128, 96, 4, 1);
    low.caps[2] = 8'd3;
    image_job[0] = low;
    first = quick_job("high, after SOLVE0 at level 3 of the aborted job");
    program_on(1, first);
    submit_on(0, low);
    wait_solve0(0, low, 3, 80000);
    push_on(1, first);

    phase("abort of the low job after it resumed");
    while (event_cycle(CtxRecord, 1, first.tag) < 0) env.wait_cycles(4);
    wait_copy(0, 0, event_cycle(CtxRecord, 1, first.tag), 40000, "RESTORE after the preemption");
    restore_at = first_copy(0, 0, event_cycle(CtxRecord, 1, first.tag));
    delay = $urandom_range(0, 2 * int'(copy_length(segment_beats(low, 6) + segment_beats(low, 9))));
    env.wait_cycles(delay);
    env.abort(0);
    rtm_report::note($sformatf("%s: abort %0d cycles after the first RESTORE request", name,
                               cycle() - restore_at));
    wait_quiet(0, 40000, "after the abort of the low job");
    expect_on(0, low, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    expect_on(1, first, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    gstatus(gstatus_word);
    rtm_report::check(gstatus_word[RTM_GSTATUS_PREEMPTED_LSB+:2] == 0 && gstatus_word[RTM_GSTATUS_SAVED_LSB+:2] == 0,
                      $sformatf("GSTATUS: no preempted or saved image after the abort (0x%08h)", gstatus_word));
    write_on(0, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);

    phase("new job of context 0 on the same buffers, preempted twice at level 3");
    next = retag(low, "low, after the abort, same buffers");
    image_job[0] = next;
    second = quick_job("high, after SOLVE0 at level 3 of the new job");
    third = quick_job("high, pushed during the RESTORE");
    program_on(1, second);
    submit_on(0, next);
    wait_solve0(0, next, 3, 80000);
    push_on(1, second);
    program_on(1, third);
    push_in_restore(0, second, third);
    expect_on(1, second, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(1, third, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(0, next, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    record = last_record_on(0);

    phase("copies and record against the rule");
    if (!model_alone(next, plan, read, written)) return;
    solve0 = pass_index(plan, RTM_PASS_SOLVE0, 3);
    check_two(next, record, solve0, solve0 + 1, batches, copies);
    rtm_report::check(copies.size() == 2 &&
                      rtm_copy_set::total(copies[0].spill) ==
                      rtm_image_block_bytes(next.width, next.height, 3) +
                      rtm_image_flow_bytes(next.width, next.height, 4) &&
                      rtm_copy_set::total(copies[1].spill) ==
                      rtm_image_flow_bytes(next.width, next.height, 3),
                      $sformatf("%s: the rule gives the whole image, then du(3) alone", name));
  endtask

  virtual task run();
    busy_memory();
    start_watching();
    set_mode(RTM_SCHED_CTX1_HIGH);
    case (name)
      "ctx_saved_level2": saved_level2();
      "ctx_saved_new_level": saved_new_level();
      "ctx_saved_level_start": saved_level_start();
      "ctx_saved_abort": saved_abort();
      default: rtm_report::fail($sformatf("no saved-plane case %s", name));
    endcase
  endtask
endclass
