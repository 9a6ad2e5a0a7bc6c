// Random jobs on both contexts with the scheduling mode changing under them

class rtm_test_ctx_random extends rtm_test_random;
  int unsigned jobs_per_context = 14;
  int unsigned mode_writes = 0;
  int unsigned refused_modes = 0;
  int unsigned full_queues[2] = '{0, 0};
  int unsigned outcomes[2][3];
  int unsigned irq_checks = 0;
  bit          producing[2] = '{1, 1};
  bit          running = 1;

  // Least preemptions every seed must reach, counted at the port
  int unsigned least_preemptions = 6;
  int unsigned least_spilled = 2;

  // Jobs drawn to hold a scratchpad image, and short jobs pushed to a high
  // context while the low job runs
  int unsigned image_jobs[2] = '{0, 0};
  int unsigned press_jobs[2] = '{0, 0};
  int unsigned press_limit = 16;
  int unsigned extra_jobs = 24;
  bit          pressing[2] = '{0, 0};

  // Mode writes made while a job of either context was preempted
  int unsigned equal_while_preempted = 0;
  int unsigned swap_while_preempted = 0;
  int unsigned other_while_preempted = 0;
  int          hold_context = -1;

  // Jobs pushed and not yet popped, in push order, and the last pyramids per context
  rtm_job      submitted[2][$];
  pyramid_t    recent_of[2][$];

  // Cycle of the last write that cleared IRQ_RAW bits, per context
  longint      cleared_at[2] = '{0, 0};

  function new(rtm_env test_env, string test_name);
    super.new(test_env, test_name);
    largest_size = 5;
    cycle_limit = 3_000_000;
  endfunction

  // Pick "ctx_random_<seed>"
  static function string match_ctx(string test_name);
    if (!(test_name.len() >= 12 && test_name.substr(0, 10) == "ctx_random_")) return "<no ctx test>";
    for (int i = 11; i < test_name.len(); i++)
      if (test_name[i] < "0" || test_name[i] > "9") return "<no ctx test>";
    return test_name;
  endfunction

  task read_counts(int ctx, output int dq, output int cq, output bit halted);
    bit [31:0] status;
    env.read_status(status, ctx);
    dq = int'(status[RTM_STATUS_DQ_COUNT_LSB+:4]);
    cq = int'(status[RTM_STATUS_CQ_COUNT_LSB+:4]);
    halted = status[RTM_STATUS_HALTED];
  endtask

  // Draw with the context's own chain of pyramids, which its record follows
  function rtm_job_random draw_for(int ctx, string label, int unsigned largest, bit allow_invalid);
    rtm_job_random job;
    recent = recent_of[ctx];
    job = draw_job($sformatf("context %0d %s", ctx, label), largest, allow_invalid);
    recent_of[ctx] = recent;
    return job;
  endfunction

  // A valid job of three or four levels whose levels 3 and 4 fit the scratchpad
  function bit holds_image(rtm_job job);
    return rtm_expected_error(job, env.stages, env.line_w, env.tri_en, env.post_en) == RTM_ERR_NONE &&
        job.levels >= 3 && env.spad_en && rtm_spad_fits(job.width, job.height, env.spad_kib);
  endfunction

  function bit long_enough(rtm_job job);
    return rtm_expected_error(job, env.stages, env.line_w, env.tri_en, env.post_en) == RTM_ERR_NONE &&
        job.levels >= 3;
  endfunction

  // Draw again until the job holds an image, or in a build without the
  // scratchpad has three levels or more; a tight budget would cut it short
  function rtm_job_random draw_image_job(int ctx, int index);
    rtm_job_random job;
    for (int tries = 0; tries < 40; tries++) begin
      job = draw_for(ctx, $sformatf("job %0d", index), largest_size, 0);
      if (job.budget_kind != rtm_job_random::BudgetTight &&
          (env.spad_en ? holds_image(job) : long_enough(job)))
        break;
    end
    if (env.spad_en ? holds_image(job) : long_enough(job)) image_jobs[ctx]++;
    return job;
  endfunction

  // Goals of the run, from the scoreboards' own observations
  function int unsigned preemptions_total();
    return env.sbs[0].preemptions_seen + env.sbs[1].preemptions_seen;
  endfunction

  function int unsigned spilled_total();
    return env.sbs[0].spilled_preemptions + env.sbs[1].spilled_preemptions;
  endfunction

  function bit spills_needed();
    return env.spad_en && spilled_total() < least_spilled;
  endfunction

  function bit goals_met();
    return preemptions_total() >= least_preemptions && !spills_needed() &&
        env.sbs[0].preemptions_seen > 0 && env.sbs[1].preemptions_seen > 0 &&
        equal_while_preempted > 0 && swap_while_preempted > 0;
  endfunction

  function string goal_summary();
    return $sformatf("%0d preemptions (%0d of context 0, %0d of context 1), %0d with SPILL and RESTORE, mode writes while preempted: %0d equal, %0d swap, %0d other",
                     preemptions_total(), env.sbs[0].preemptions_seen, env.sbs[1].preemptions_seen,
                     spilled_total(), equal_while_preempted, swap_while_preempted,
                     other_while_preempted);
  endfunction

  // Push jobs in bursts, at times until the descriptor queue is full. While
  // a goal is open, add jobs and draw more of them to hold an image.
  task produce(int ctx);
    int pushed = 0;
    while ((pushed < int'(jobs_per_context) ||
            (!goals_met() && pushed < int'(jobs_per_context + extra_jobs))) &&
           env.sb.now < cycle_limit) begin
      int burst = $urandom_range(1, 4) == 1 ? RTM_DQ_DEPTH : $urandom_range(1, 3);
      for (int i = 0; i < burst && pushed < int'(jobs_per_context + extra_jobs); i++) begin
        int dq, cq;
        bit halted;
        rtm_job_random job;
        read_counts(ctx, dq, cq, halted);
        if (dq >= RTM_DQ_DEPTH) begin
          full_queues[ctx]++;
          env.sb.cov.sample_queue(dq, 0);
          break;
        end
        if ($urandom_range(0, 9) < (goals_met() ? 2 : 5)) job = draw_image_job(ctx, pushed);
        else job = draw_for(ctx, $sformatf("job %0d", pushed), largest_size, 1);
        phase($sformatf("context %0d job %0d tag 0x%0h: %s (expected error 0x%02h)", ctx, pushed,
                        job.tag, job.settings(), job.expected_error()));
        env.submit(job, 0, ctx);
        submitted[ctx].push_back(job);
        pushed++;
      end
      pause(ctx, $urandom_range(200, 20_000));
    end
    producing[ctx] = 0;
  endtask

  // Wait, and while the mode makes this context high and a job of the other
  // context runs, push a short job each time the descriptor queue is empty
  task pause(int ctx, int unsigned cycles);
    longint end_at = env.sb.now + cycles;
    int other = 1 - ctx;
    while (env.sb.now < end_at) begin
      env.wait_cycles(40);
      if (pressing[ctx] && press_jobs[ctx] < press_limit &&
          env.sched_mode == (ctx == 0 ? RTM_SCHED_CTX0_HIGH : RTM_SCHED_CTX1_HIGH) &&
          env.sbs[other].in_progress() && !env.sbs[other].is_preempted()) begin
        int dq, cq;
        bit halted;
        read_counts(ctx, dq, cq, halted);
        if (dq == 0 && !halted && env.sbs[other].in_progress()) begin
          rtm_job_random job = draw_for(ctx, $sformatf("press %0d", press_jobs[ctx]), 1, 0);
          phase($sformatf("context %0d press job %0d tag 0x%0h while context %0d runs %s: %s",
                          ctx, press_jobs[ctx], job.tag, other,
                          env.sbs[other].running[0].job.describe(), job.settings()));
          env.submit(job, 0, ctx);
          submitted[ctx].push_back(job);
          press_jobs[ctx]++;
        end
      end
    end
  endtask

  // Interrupt bits of the records that entered since the last clear, then clear them
  task check_interrupts(int ctx);
    bit [31:0] raw;
    longint read_at = env.sb.now;
    bit [31:0] expected = 0;
    env.apb.read(env.page(ctx, RTM_REG_IRQ_RAW), raw);
    foreach (env.sbs[ctx].record_log[i]) begin
      rtm_scoreboard::record_event_t entry = env.sbs[ctx].record_log[i];
      if (entry.at > cleared_at[ctx] && entry.at < read_at) expected |= 32'd1 << entry.outcome;
    end
    irq_checks++;
    rtm_report::check((raw & expected) == expected,
                      $sformatf("context %0d: IRQ_RAW 0x%02h holds 0x%02h of the records pushed since cycle %0d",
                                ctx, raw, expected, cleared_at[ctx]));
    check_irq_pin(ctx);
    env.apb.write(env.page(ctx, RTM_REG_IRQ_RAW), raw);
    cleared_at[ctx] = env.sb.now;
  endtask

  task check_irq_pin(int ctx);
    bit [31:0] first_read, second_read;
    bit [1:0] pins;
    env.apb.read(env.page(ctx, RTM_REG_IRQ_STATUS), first_read);
    env.wait_cycles(2);
    pins = env.sys.irq;
    env.apb.read(env.page(ctx, RTM_REG_IRQ_STATUS), second_read);
    if (first_read == second_read)
      rtm_report::check(pins[ctx] === (first_read != 0),
                        $sformatf("context %0d: irq[%0d] %b with IRQ_STATUS 0x%02h", ctx, ctx,
                                  pins[ctx], first_read));
  endtask

  // Pop records at random times and check them in push order
  task consume(int ctx);
    while (producing[ctx] || submitted[ctx].size() > 0) begin
      int dq, cq;
      bit halted;
      // Now and then leave the records long enough to fill the completion queue
      env.wait_cycles($urandom_range(0, 5) == 0 ? $urandom_range(50_000, 150_000) :
                      $urandom_range(100, 12_000));
      read_counts(ctx, dq, cq, halted);
      if (cq == RTM_CQ_DEPTH) full_queues[ctx]++;
      for (int i = 0; i < cq; i++) begin
        bit [RTM_CMPL_W-1:0] record;
        rtm_job_random job;
        int outcome;
        env.pop_record(record, ctx);
        if (submitted[ctx].size() == 0) begin
          rtm_report::fail($sformatf("context %0d: record 0x%0h with no job pushed", ctx,
                                     record[RTM_CMPL_TAG_LSB+:32]));
          continue;
        end
        void'($cast(job, submitted[ctx].pop_front()));
        outcome = rtm_scoreboard::outcome_of(record);
        rtm_report::check_eq(record[RTM_CMPL_TAG_LSB+:32], job.tag,
                             $sformatf("context %0d: record in push order", ctx));
        if (outcome >= 0 && outcome < 3) outcomes[ctx][outcome]++;
        recent = recent_of[ctx];
        note_done(job, outcome);
        recent_of[ctx] = recent;

        // An invalid descriptor halts its context alone until the error is cleared
        if (outcome == RTM_OUT_ERROR) begin
          read_counts(ctx, dq, cq, halted);
          rtm_report::check(halted, $sformatf("context %0d halted after the error of %s", ctx,
                                              job.describe()));
          rtm_report::check_eq(rtm_scoreboard::err_code_of(record), job.expected_error(),
                               $sformatf("context %0d: error code of %s", ctx, job.describe()));
          env.apb.write(env.page(ctx, RTM_REG_CMD), 32'd1 << RTM_CMD_ERR_CLEAR);
        end
      end
      if (cq > 0) check_interrupts(ctx);
    end
  endtask

  function int preempted_context();
    for (int c = 0; c < 2; c++) if (env.sbs[c].is_preempted()) return c;
    return -1;
  endfunction

  // Context whose running job the other context should press, while a goal is open
  function int press_target();
    rtm_job job;
    int low = -1;
    if (goals_met() || hold_context >= 0) return -1;
    for (int c = 0; c < 2; c++)
      if (env.sbs[c].in_progress() && !env.sbs[c].is_preempted()) low = c;
    if (low < 0) return -1;
    job = env.sbs[low].running[0].job;
    if (rtm_expected_error(job, env.stages, env.line_w, env.tri_en, env.post_en) != RTM_ERR_NONE)
      return -1;
    if (preemptions_total() < least_preemptions || (spills_needed() && holds_image(job)) ||
        env.sbs[low].preemptions_seen == 0 || equal_while_preempted == 0 || swap_while_preempted == 0)
      return low;
    return -1;
  endfunction

  task write_mode(bit [1:0] mode);
    env.write_sched(mode);
    if (mode == 2'd3) refused_modes++;
    else mode_writes++;
  endtask

  // While a job is preempted: equal mode, or the preempted context made high
  task answer_preemption(int low);
    bit [1:0] swapped = low == 0 ? RTM_SCHED_CTX0_HIGH : RTM_SCHED_CTX1_HIGH;
    bit [1:0] mode;
    if (equal_while_preempted == 0) mode = RTM_SCHED_EQUAL;
    else if (swap_while_preempted == 0) mode = swapped;
    else mode = 2'($urandom_range(0, 2));
    phase($sformatf("mode %0d written while context %0d's %s is preempted", mode, low,
                    env.sbs[low].running[0].job.describe()));
    write_mode(mode);

    // Count the write only if the job stayed preempted across it
    if (!env.sbs[low].is_preempted()) return;
    if (mode == RTM_SCHED_EQUAL) equal_while_preempted++;
    else if (mode == swapped) swap_while_preempted++;
    else other_while_preempted++;
    hold_context = low;
  endtask

  // Mode writes: answer a fresh preemption, press the running job while a
  // goal is open, and otherwise a random mode at random times, now and then
  // the refused value
  task change_modes();
    longint next_random = env.sb.now + $urandom_range(2_000, 40_000);
    int unsigned answered = 0;
    while (running) begin
      int low;
      env.wait_cycles($urandom_range(30, 200));
      if (!running) break;

      // Let a mode written while preempted act until the job is back
      if (hold_context >= 0 && !env.sbs[hold_context].is_preempted()) begin
        hold_context = -1;
        next_random = env.sb.now + $urandom_range(2_000, 20_000);
      end

      low = preempted_context();
      if (low >= 0 && hold_context < 0 && preemptions_total() != answered &&
          (equal_while_preempted == 0 || swap_while_preempted == 0 || $urandom_range(0, 3) == 0)) begin
        answered = preemptions_total();
        answer_preemption(low);
        continue;
      end

      low = press_target();
      pressing = '{0, 0};
      if (low >= 0) begin
        bit [1:0] mode = low == 0 ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH;
        pressing[1 - low] = 1;
        if (env.sched_mode != mode) begin
          phase($sformatf("context %0d made high to press context %0d's %s", 1 - low, low,
                          env.sbs[low].running[0].job.describe()));
          write_mode(mode);
        end
        next_random = env.sb.now + $urandom_range(2_000, 40_000);
        continue;
      end

      if (env.sb.now >= next_random && hold_context < 0) begin
        write_mode($urandom_range(0, 9) == 0 ? 2'd3 : 2'($urandom_range(0, 2)));
        next_random = env.sb.now + $urandom_range(2_000, 40_000);
      end
    end
  endtask

  virtual task run();
    bit [31:0] status;
    void'($urandom(seed));
    phase($sformatf("seed %0d, %0d jobs on each context, up to size %0d", seed, jobs_per_context,
                    largest_size));
    draw_memory();
    env.sbs[1].memory_nominal = env.sb.memory_nominal;
    for (int c = 0; c < 2; c++) env.apb.write(env.page(c, RTM_REG_IRQ_EN), (32'd1 << RTM_IRQ_W) - 1);
    env.write_sched(2'($urandom_range(0, 2)));
    fork
      change_modes();
    join_none
    fork
      produce(0);
      produce(1);
      consume(0);
      consume(1);
    join
    running = 0;

    env.read_gstatus(status);
    phase($sformatf("%0d mode writes and %0d refused, %0d preemptions on the taps (%0d in which the other context ran nothing), GSTATUS 0x%08h",
                    mode_writes, refused_modes, env.ctx_mon.turns, env.ctx_mon.empty_turns, status));
    for (int c = 0; c < 2; c++)
      phase($sformatf("context %0d: %0d done, %0d error, %0d aborted; %0d jobs preempted, %0d preemptions, %0d with SPILL, %0d with RESTORE; queue full %0d times",
                      c, outcomes[c][RTM_OUT_DONE], outcomes[c][RTM_OUT_ERROR],
                      outcomes[c][RTM_OUT_ABORTED], env.sbs[c].preempted_jobs,
                      env.sbs[c].preemptions_seen, env.sbs[c].spills_seen,
                      env.sbs[c].restores_seen, full_queues[c]));
    phase($sformatf("%0d and %0d jobs drawn to hold an image, %0d and %0d press jobs; %s",
                    image_jobs[0], image_jobs[1], press_jobs[0], press_jobs[1], goal_summary()));
    rtm_report::check(outcomes[0][RTM_OUT_DONE] > 0 && outcomes[1][RTM_OUT_DONE] > 0,
                      "both contexts completed jobs");
    env.wait_gdrained(50_000, "end of the run");

    // The run must have done its job
    rtm_report::check(preemptions_total() >= least_preemptions,
                      $sformatf("at least %0d preemptions at the port: %s", least_preemptions,
                                goal_summary()));
    rtm_report::check(env.sbs[0].preemptions_seen > 0 && env.sbs[1].preemptions_seen > 0,
                      $sformatf("preemptions of both contexts: %s", goal_summary()));
    if (env.spad_en)
      rtm_report::check(spilled_total() >= least_spilled,
                        $sformatf("at least %0d preemptions with SPILL and RESTORE: %s",
                                  least_spilled, goal_summary()));
    else
      phase("no SPILL minimum in a build without the scratchpad");
    rtm_report::check(equal_while_preempted > 0 && swap_while_preempted > 0,
                      $sformatf("equal mode and a swap of the high context written while a job was preempted: %s",
                                goal_summary()));
  endtask
endclass
