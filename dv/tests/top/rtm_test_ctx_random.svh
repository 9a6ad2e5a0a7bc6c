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
  function rtm_job_random draw_for(int ctx, int index);
    rtm_job_random job;
    recent = recent_of[ctx];
    job = draw_job($sformatf("context %0d job %0d", ctx, index), largest_size, 1);
    recent_of[ctx] = recent;
    return job;
  endfunction

  // Push jobs in bursts, at times until the descriptor queue is full
  task produce(int ctx);
    int pushed = 0;
    while (pushed < int'(jobs_per_context) && env.sb.now < cycle_limit) begin
      int burst = $urandom_range(1, 4) == 1 ? RTM_DQ_DEPTH : $urandom_range(1, 3);
      for (int i = 0; i < burst && pushed < int'(jobs_per_context); i++) begin
        int dq, cq;
        bit halted;
        rtm_job_random job;
        read_counts(ctx, dq, cq, halted);
        if (dq >= RTM_DQ_DEPTH) begin
          full_queues[ctx]++;
          env.sb.cov.sample_queue(dq, 0);
          break;
        end
        job = draw_for(ctx, pushed);
        phase($sformatf("context %0d job %0d tag 0x%0h: %s (expected error 0x%02h)", ctx, pushed,
                        job.tag, job.settings(), job.expected_error()));
        env.submit(job, 0, ctx);
        submitted[ctx].push_back(job);
        pushed++;
      end
      env.wait_cycles($urandom_range(200, 20_000));
    end
    producing[ctx] = 0;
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

  // Scheduling mode at random times, now and then the refused value
  task change_modes();
    while (running) begin
      bit [1:0] mode;
      env.wait_cycles($urandom_range(2_000, 40_000));
      if (!running) break;
      mode = $urandom_range(0, 9) == 0 ? 2'd3 : 2'($urandom_range(0, 2));
      env.write_sched(mode);
      if (mode == 2'd3) refused_modes++;
      else mode_writes++;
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
    phase($sformatf("%0d mode writes and %0d refused, %0d context switches at the port, GSTATUS 0x%08h",
                    mode_writes, refused_modes, env.switches, status));
    for (int c = 0; c < 2; c++)
      phase($sformatf("context %0d: %0d done, %0d error, %0d aborted; %0d jobs preempted, %0d preemptions, %0d with SPILL, %0d with RESTORE; queue full %0d times",
                      c, outcomes[c][RTM_OUT_DONE], outcomes[c][RTM_OUT_ERROR],
                      outcomes[c][RTM_OUT_ABORTED], env.sbs[c].preempted_jobs,
                      env.sbs[c].preemptions_seen, env.sbs[c].spills_seen,
                      env.sbs[c].restores_seen, full_queues[c]));
    rtm_report::check(outcomes[0][RTM_OUT_DONE] > 0 && outcomes[1][RTM_OUT_DONE] > 0,
                      "both contexts completed jobs");
    env.wait_gdrained(50_000, "end of the run");
  endtask
endclass
