// Saved planes of a low job at a striped level in the scratchpad

class rtm_test_ctx_saved_striped extends rtm_test_ctx_saved;
  // Level 3 of 344 x 56 is 43 pixels wide, two stripes on a 40-pixel chain
  localparam int Width = 344;
  localparam int Height = 56;
  localparam int Level = 3;

  // Preemptions that reached the cases of this test, over both runs
  int partial_spills = 0;
  int second_du_between = 0;

  function new(rtm_env test_env);
    super.new(test_env, "ctx_saved_striped");
  endfunction

  // Four SOLVE passes at level 3, so that two of them write the second du plane
  function rtm_job striped_low(string label);
    rtm_job job = case_job(label, "dtex", Width, Height, 4, 1);
    job.caps = '{8'd1, 8'd1, 8'd4, 8'd2};
    return job;
  endfunction

  // The next frame pair, whose levels 3 and 4 write every scratchpad plane
  // of the low job in the batch
  function rtm_job striped_high(string label);
    rtm_job job = case_job(label, "dtex", Width, Height, 4, 1, 0, 2);
    job.caps = '{8'd0, 8'd0, 8'd1, 8'd1};
    return job;
  endfunction

  // Whether pass i writes the second du plane of a striped level
  static function bit second_du_pass(rtm_plan plan, int i);
    int solves = 0;
    if (plan.passes[i].kind != RTM_PASS_SOLVE || !plan.striped(plan.passes[i].level)) return 0;
    for (int j = 1; j <= i; j++)
      if (plan.passes[j].level == plan.passes[i].level && plan.passes[j].kind == RTM_PASS_SOLVE) solves++;
    return solves % 2 == 0;
  endfunction

  // Stop where the build or the model does not give the pass list the test aims at
  function bit usable(rtm_job job, rtm_plan plan, int first, int kinds[$], int levels[$]);
    string expected = "";
    string seen = "";
    rtm_report::check(striped_level(job, Level) && has_image(job),
                      $sformatf("%s: level %0d of width %0d is striped on the %0d-pixel chain and held in the scratchpad",
                                job.describe(), Level, rtm_level_width(job.width, Level), env.stripe_w));
    if (!striped_level(job, Level) || !has_image(job)) return 0;
    foreach (kinds[i]) begin
      expected = {expected, $sformatf(" %s%0d", rtm_plan::kind_name(kinds[i]), levels[i])};
      if (first >= 0 && first + i < plan.passes.size())
        seen = {seen, $sformatf(" %s%0d", rtm_plan::kind_name(plan.passes[first+i].kind),
                                plan.passes[first+i].level)};
    end
    rtm_report::check(seen == expected, $sformatf("%s: passes%s from pass %0d of %s, expected%s",
                                                  job.describe(), seen, first, plan.describe(), expected));
    return seen == expected;
  endfunction

  // AW requests of the low job into the second du plane of the level between two cycles
  function int second_du_writes(rtm_job job, longint from, longint to);
    int count = 0;
    foreach (events[i])
      if (events[i].cycle > from && events[i].cycle < to && events[i].ctx == 0 &&
          events[i].kind == CtxWrite && events[i].addr >= work_du2(job, Level) &&
          events[i].addr < work_end(job, Level))
        count++;
    return count;
  endfunction

  // Count the preemptions that reached the two cases: a SPILL at the striped
  // level that leaves out a saved plane, and a SOLVE that writes the second
  // du plane between two preemptions. Both are taken from the SPILLs that the
  // model matched and from the bursts seen at the port.
  function void count_cases(rtm_job job, ref rtm_ctx_batch batches[$]);
    rtm_scoreboard::spill_t spills[$];
    rtm_plan plan;
    int k = 0;
    int previous = -1;
    if (!matched_spills(0, job, plan, spills)) return;
    foreach (spills[i]) begin
      rtm_scoreboard::spill_t spill = spills[i];
      if (spill.kept) continue;
      if (k >= batches.size()) break;

      // Check the SPILL against its bursts
      if (spill.next_level == Level && plan.striped(Level) && spill.written > 0 &&
          spill.written < spill.bytes && rtm_copy_set::total(batches[k].spill_bursts) == spill.written) begin
        partial_spills++;
        rtm_report::note($sformatf("%s: preemption %0d after pass %0d (%s%0d) spills %0d of the %0d bytes of its image",
                                   job.describe(), k + 1, spill.boundary,
                                   rtm_plan::kind_name(spill.kind), spill.level, spill.written,
                                   spill.bytes));
      end

      // Look for the second du plane between this preemption and the last
      if (k > 0 && previous >= 0 && spill.boundary > previous) begin
        int passes = 0;
        int writes = second_du_writes(job, batches[k-1].back, batches[k].first_take);
        for (int p = previous + 1; p <= spill.boundary; p++)
          if (plan.passes[p].level == Level && second_du_pass(plan, p)) passes++;
        if (passes > 0 && writes > 0) begin
          second_du_between++;
          rtm_report::note($sformatf("%s: between preemptions %0d and %0d a SOLVE wrote the second du plane of level %0d (%0d AW bursts), SPILL of %0d bytes after it",
                                     job.describe(), k, k + 1, Level, writes, spill.written));
        end
      end
      previous = spill.boundary;
      k++;
    end
  endfunction

  // Every check of a run: record fields, copies burst by burst against the
  // rule, bytes against the job alone, and the SPILL bytes the rule gives
  function void check_run(rtm_job job, bit [RTM_CMPL_W-1:0] record, int boundaries[$],
                          longint expected[$]);
    rtm_ctx_batch batches[$];
    rtm_copy_set copies[$];
    string seen = "";
    string wanted = "";
    check_low_job(0, job, record, batches);
    rtm_report::check(batches.size() == boundaries.size(),
                      $sformatf("%s: preempted %0d times (%0d)", job.describe(), boundaries.size(),
                                batches.size()));
    check_planned_copies(0, job, record, boundaries, copies);
    foreach (copies[k]) seen = {seen, $sformatf(" %0d", rtm_copy_set::total(copies[k].spill))};
    foreach (expected[k]) wanted = {wanted, $sformatf(" %0d", expected[k])};
    rtm_report::check(seen == wanted, $sformatf("%s: SPILL bytes of the rule%s, from the planes%s",
                                                job.describe(), seen, wanted));
    count_cases(job, batches);
  endfunction

  // Preemption at every boundary from SOLVE0 at level 4 to GRAD at level 2,
  // each high job pushed during the RESTORE before it
  task every_boundary();
    rtm_job low, high;
    rtm_job highs[$];
    rtm_plan plan;
    bit [RTM_CMPL_W-1:0] record;
    longint read, written;
    longint block, flow4, flow3, du3;
    int boundaries[$];
    int first;

    phase("run 1: low job preempted at every boundary of striped level 3");
    low = striped_low("low, preempted at every boundary from SOLVE0 at level 4 to GRAD at level 2");
    high = striped_high("high");
    if (!model_alone(low, plan, read, written)) return;
    first = pass_index(plan, RTM_PASS_SOLVE0, 4);
    if (!usable(low, plan, first,
                '{RTM_PASS_SOLVE0, RTM_PASS_FINAL, RTM_PASS_GRAD, RTM_PASS_SOLVE, RTM_PASS_SOLVE,
                  RTM_PASS_SOLVE, RTM_PASS_SOLVE, RTM_PASS_PROP, RTM_PASS_GRAD},
                '{4, 4, 3, 3, 3, 3, 3, 3, 2}))
      return;
    for (int b = first; b <= first + 8; b++) begin
      boundaries.push_back(b);
      highs.push_back(retag(high, $sformatf("high %0d, after pass %0d (%s%0d)", highs.size() + 1, b,
                                            rtm_plan::kind_name(plan.passes[b].kind),
                                            plan.passes[b].level)));
    end

    // Push each high job during the RESTORE before it
    image_job[0] = low;
    program_on(1, highs[0]);
    submit_on(0, low);
    wait_solve0(0, low, 4, 80000);
    push_on(1, highs[0]);
    for (int i = 1; i < highs.size(); i++) begin
      program_on(1, highs[i]);
      push_in_restore(0, highs[i-1], highs[i]);
      expect_on(1, highs[i-1], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    end
    expect_on(1, highs[highs.size()-1], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(0, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    record = last_record_on(0);

    // Give the planes each SPILL copies
    phase("run 1: copies and record against the rule");
    block = rtm_image_block_bytes(Width, Height, Level);
    flow4 = rtm_image_flow_bytes(Width, Height, 4);
    flow3 = rtm_image_flow_bytes(Width, Height, Level);
    du3 = block - longint'(rtm_level_height(Height, Level)) *
        rtm_grad_stride(rtm_level_width(Width, Level));
    check_run(low, record, boundaries,
              '{rtm_image_block_bytes(Width, Height, 4), flow4, block, du3, 0, du3, 0, flow3, 0});
  endtask

  // Preemption after GRAD at level 3, after each SOLVE that writes the
  // second du plane, whose SPILL copies the du(3) that the SOLVE before it
  // wrote, and after the fifth SOLVE, so that PROP reads the du(3) of a RESTORE
  task alternate_solves();
    rtm_job low, high;
    rtm_job highs[$];
    rtm_plan plan;
    bit [RTM_CMPL_W-1:0] record;
    longint read, written, block, du3;
    int boundaries[$];
    int grad;

    phase("run 2: low job preempted after GRAD, after the SOLVE passes that write the second du plane and after the last SOLVE");
    low = striped_low("low, preempted after GRAD, the even SOLVE passes and the last SOLVE at level 3");
    low.caps[Level-1] = 8'd5;
    high = striped_high("high, second run");
    if (!model_alone(low, plan, read, written)) return;
    grad = pass_index(plan, RTM_PASS_GRAD, Level);
    if (!usable(low, plan, grad,
                '{RTM_PASS_GRAD, RTM_PASS_SOLVE, RTM_PASS_SOLVE, RTM_PASS_SOLVE, RTM_PASS_SOLVE,
                  RTM_PASS_SOLVE, RTM_PASS_PROP},
                '{3, 3, 3, 3, 3, 3, 3}))
      return;
    boundaries = '{grad, grad + 2, grad + 4, grad + 5};
    foreach (boundaries[i])
      highs.push_back(retag(high, $sformatf("high %0d, after pass %0d (%s%0d)", i + 1, boundaries[i],
                                            rtm_plan::kind_name(plan.passes[boundaries[i]].kind),
                                            plan.passes[boundaries[i]].level)));

    // Push after GRAD reads level 3, then at the first AW of each second du
    // plane, then during the RESTORE before the fifth SOLVE
    image_job[0] = low;
    program_on(1, highs[0]);
    submit_on(0, low);
    wait_solve0(0, low, Level, 200000);
    push_on(1, highs[0]);
    for (int i = 1; i < 3; i++) begin
      program_on(1, highs[i]);
      while (event_cycle(CtxRecord, 1, highs[i-1].tag) < 0) env.wait_cycles(4);
      wait_request(0, 1, work_du2(low, Level), work_end(low, Level), 200000,
                   $sformatf("%s: SOLVE writing the second du plane after preemption %0d",
                             low.describe(), i));
      push_on(1, highs[i]);
      expect_on(1, highs[i-1], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    end
    program_on(1, highs[3]);
    push_in_restore(0, highs[2], highs[3]);
    expect_on(1, highs[2], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(1, highs[3], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(0, low, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    record = last_record_on(0);

    phase("run 2: copies and record against the rule");
    block = rtm_image_block_bytes(Width, Height, Level);
    du3 = block - longint'(rtm_level_height(Height, Level)) *
        rtm_grad_stride(rtm_level_width(Width, Level));
    check_run(low, record, boundaries, '{block + rtm_image_flow_bytes(Width, Height, 4), du3, du3, du3});
  endtask

  virtual task run();
    busy_memory();
    start_watching();
    set_mode(RTM_SCHED_CTX1_HIGH);
    every_boundary();
    alternate_solves();

    // Fail a run that never reached the cases it exists for
    rtm_report::check(partial_spills > 0,
                      $sformatf("a SPILL at striped level %0d left out a saved plane (%0d preemptions)",
                                Level, partial_spills));
    rtm_report::check(second_du_between > 0,
                      $sformatf("a SOLVE wrote the second du plane of level %0d between two preemptions (%0d times)",
                                Level, second_du_between));
  endtask
endclass
