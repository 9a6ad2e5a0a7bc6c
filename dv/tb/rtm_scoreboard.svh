// Job scoreboard against the reference model

class rtm_scoreboard;
  typedef struct {
    rtm_job job;
    longint start;
    longint last_b;
    longint start_rd_bytes;
    longint start_wr_bytes;
  } running_t;

  virtual rtm_sys_if sys;
  virtual rtm_axi_if axi;
  rtm_axi_mem        mem;

  rtm_job            pending[$];
  running_t          running[$];
  bit [RTM_CMPL_W-1:0] records[$];
  rtm_job            record_jobs[$];

  // Slack in cycles allowed between the record's cycle count and the bus
  int unsigned       cycle_slack = 4;
  bit                verbose_check = 1;

  longint            now = 0;
  int unsigned       jobs_checked = 0;
  int unsigned       desc_taken = 0;
  bit [RTM_CMPL_W-1:0] last_record;
  longint            last_job_cycles = 0;
  longint            last_rd_bytes = 0;
  longint            last_wr_bytes = 0;

  // Build of the design under test
  int                stages = 32;
  int                line_w = 960;
  bit                tri_en = 1;
  bit                post_en = 1;

  // Memory no slower than the model the deadline bound assumes
  bit                memory_nominal = 0;

  rtm_coverage       cov = new();
  int unsigned       deadline_jobs = 0;
  int unsigned       budget_jobs = 0;
  longint            clamped_total = 0;
  int unsigned       clamped_jobs = 0;

  function new(virtual rtm_sys_if sys_bus, virtual rtm_axi_if axi_bus, rtm_axi_mem memory);
    sys = sys_bus;
    axi = axi_bus;
    mem = memory;
  endfunction

  function void set_build(int build_stages, int build_line_w, bit build_tri, bit build_post);
    stages = build_stages;
    line_w = build_line_w;
    tri_en = build_tri;
    post_en = build_post;
  endfunction

  // Register a job that software has just pushed
  function void pushed(rtm_job job);
    pending.push_back(job.copy());
  endfunction

  // Forget queued jobs that an abort dropped
  function void drop_pending();
    pending.delete();
  endfunction

  static function int outcome_of(bit [RTM_CMPL_W-1:0] record);
    return int'(record[RTM_CMPL_STATUS_LSB+RTM_CQS_OUTCOME_LSB+:2]);
  endfunction

  static function int err_code_of(bit [RTM_CMPL_W-1:0] record);
    return int'(record[RTM_CMPL_STATUS_LSB+RTM_CQS_ERR_CODE_LSB+:8]);
  endfunction

  // Close the running job after a reset of the block; only its writes are checked
  function void on_reset();
    foreach (running[i]) begin
      bit [RTM_CMPL_W-1:0] record = '0;
      int mismatches;
      record[RTM_CMPL_TAG_LSB+:32] = running[i].job.tag;
      record[RTM_CMPL_STATUS_LSB+RTM_CQS_OUTCOME_LSB+:2] = RTM_OUT_ABORTED;
      mismatches = rtm_dpi_job_check(running[i].job.desc(), record, 1);
      rtm_report::check(mismatches == 0,
                        $sformatf("%s cut by reset: %0d writes outside its buffers",
                                  running[i].job.describe(), mismatches));
    end
    running.delete();
    pending.delete();
    records.delete();
    record_jobs.delete();
    rtm_dpi_engine_reset();
  endfunction

  function void on_desc(bit [RTM_DESC_W-1:0] taken);
    running_t entry;
    desc_taken++;
    if (pending.size() == 0) begin
      rtm_report::fail("descriptor taken by the engine with no push outstanding");
      return;
    end
    entry.job = pending.pop_front();
    entry.start = now;
    entry.last_b = now;
    entry.start_rd_bytes = mem.rd_bytes;
    entry.start_wr_bytes = mem.wr_bytes;
    rtm_report::check(taken === entry.job.desc(),
                      $sformatf("descriptor taken for %s equals the settings at its push",
                                entry.job.describe()));
    if (taken !== entry.job.desc())
      $display("  seen     %h\n  expected %h", taken, entry.job.desc());
    mem.attr = entry.job.attr;
    mem.check_attr = 1;
    running.push_back(entry);
  endfunction

  // Every pushed job completed and every record was read
  function void final_checks();
    rtm_report::check(pending.size() == 0 && running.size() == 0 && records.size() == 0,
                      $sformatf("scoreboard empty at the end: %0d queued, %0d running, %0d unread",
                                pending.size(), running.size(), records.size()));
  endfunction

  function void on_cmpl(bit [RTM_CMPL_W-1:0] record);
    running_t entry;
    int mismatches;
    longint cycles = longint'(record[RTM_CMPL_CYCLES_LSB+:32]);
    longint elapsed;
    if (running.size() == 0) begin
      rtm_report::fail($sformatf("completion record with tag 0x%0h for no running job",
                                 record[RTM_CMPL_TAG_LSB+:32]));
      return;
    end
    entry = running.pop_front();
    elapsed = now - entry.start;
    rtm_report::check(record[RTM_CMPL_TAG_LSB+:32] == entry.job.tag,
                      $sformatf("record tag 0x%0h belongs to %s", record[RTM_CMPL_TAG_LSB+:32],
                                entry.job.describe()));

    // Compare every write and every record field but cycles with the model
    mismatches = rtm_dpi_job_check(entry.job.desc(), record, int'(verbose_check));
    rtm_report::check(mismatches == 0,
                      $sformatf("model check of %s (outcome %0d, error 0x%02h): %0d mismatches",
                                entry.job.describe(), outcome_of(record), err_code_of(record),
                                mismatches));

    // Check the counters of a done record against the bus
    last_rd_bytes = mem.rd_bytes - entry.start_rd_bytes;
    last_wr_bytes = mem.wr_bytes - entry.start_wr_bytes;
    if (outcome_of(record) == RTM_OUT_DONE) begin
      rtm_report::check(cycles <= elapsed + cycle_slack &&
                        cycles + cycle_slack >= entry.last_b - entry.start,
                        $sformatf("%s cycle count %0d within [%0d, %0d] seen on the bus",
                                  entry.job.describe(), cycles, entry.last_b - entry.start, elapsed));
      rtm_report::check(longint'(record[RTM_CMPL_RD_BYTES_LSB+:32]) == last_rd_bytes &&
                        longint'(record[RTM_CMPL_WR_BYTES_LSB+:32]) == last_wr_bytes,
                        $sformatf("%s byte counts %0d read, %0d written; bus shows %0d and %0d",
                                  entry.job.describe(), record[RTM_CMPL_RD_BYTES_LSB+:32],
                                  record[RTM_CMPL_WR_BYTES_LSB+:32], last_rd_bytes, last_wr_bytes));
    end
    check_error_code(entry.job, record);
    if (outcome_of(record) == RTM_OUT_DONE) check_deadline(entry.job, record);
    cov.sample_outcome(outcome_of(record), record[RTM_CMPL_STATUS_LSB+:32]);
    if (record[RTM_CMPL_CLAMPED_LSB+:32] != 0) begin
      clamped_jobs++;
      clamped_total += longint'(record[RTM_CMPL_CLAMPED_LSB+:32]);
    end
    rtm_report::note($sformatf("completed %s: outcome %0d, error 0x%02h, %0d cycles, CQ_STATUS 0x%08h, passes 0x%08h, clamped %0d",
                               entry.job.describe(), outcome_of(record), err_code_of(record), cycles,
                               record[RTM_CMPL_STATUS_LSB+:32], record[RTM_CMPL_PASSES_LSB+:32],
                               record[RTM_CMPL_CLAMPED_LSB+:32]));
    last_record = record;
    last_job_cycles = elapsed;
    records.push_back(record);
    record_jobs.push_back(entry.job);
    jobs_checked++;
  endfunction

  // An invalid descriptor ends with the first failing check of the table
  function void check_error_code(rtm_job job, bit [RTM_CMPL_W-1:0] record);
    int expected = rtm_expected_error(job, stages, line_w, tri_en, post_en);
    if (expected == RTM_ERR_NONE) return;
    rtm_report::check(outcome_of(record) == RTM_OUT_ERROR && err_code_of(record) == expected,
                      $sformatf("%s: invalid descriptor ends with error 0x%02h, record shows outcome %0d error 0x%02h",
                                job.describe(), expected, outcome_of(record), err_code_of(record)));
    cov.sample_error(expected, 0);
  endfunction

  // Deadline rule against the nominal lengths. T is bounded from the record: a
  // pass lasts at least one cycle a pixel (PYR four pixels a cycle), and the
  // record's cycle count covers every pass.
  function void check_deadline(rtm_job job, bit [RTM_CMPL_W-1:0] record);
    rtm_plan plan = new(stages, job);
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    longint cycles = longint'(record[RTM_CMPL_CYCLES_LSB+:32]);
    longint budget = longint'(job.budget);
    longint start_least = 0;
    longint last_solve_least = -1;
    longint writeout_least = 0;
    longint job_nominal;
    string what;

    plan.from_record(record);
    cov.sample_plan(plan, status);
    if (status[RTM_CQS_DEADLINE]) deadline_jobs++;
    if (budget == 0 || status[RTM_CQS_SEQ_START]) begin
      rtm_report::check(!status[RTM_CQS_DEADLINE],
                        $sformatf("%s: no DEADLINE without a budget or in a sequence start (CQ_STATUS 0x%08h)",
                                  job.describe(), status));
      return;
    end
    budget_jobs++;
    job_nominal = plan.job_nominal();
    what = $sformatf("%s budget %0d, nominal job %0d, %0d cycles, passes %s", job.describe(), budget,
                     job_nominal, cycles, plan.describe());
    rtm_report::note({"deadline check: ", what});

    // Record fields of the refusal
    foreach (plan.faults[i]) rtm_report::fail({what, ": ", plan.faults[i]});
    if (plan.deadline)
      rtm_report::check(status[RTM_CQS_NO_FLOW] == (plan.dl_level == job.levels && plan.dl_pass == 0),
                        $sformatf("%s: NO_FLOW %0b with DL_LEVEL %0d DL_PASS %0d", what,
                                  status[RTM_CQS_NO_FLOW], plan.dl_level, plan.dl_pass));

    // Every launched pass passed its check: T_min + nominal + write-out fits the budget
    foreach (plan.passes[i]) begin
      rtm_pass_t pass = plan.passes[i];
      if (pass.checked) begin
        longint need = start_least + pass.nominal + plan.writeout_after(pass.kind, pass.level);
        rtm_report::check(need <= budget,
                          $sformatf("%s: %s at level %0d launched although T >= %0d, N >= %0d and R = %0d exceed the budget",
                                    what, rtm_plan::kind_name(pass.kind), pass.level, start_least,
                                    pass.nominal, plan.writeout_after(pass.kind, pass.level)));
        if (pass.kind == RTM_PASS_SOLVE && plan.deadline && pass.level == plan.dl_level)
          last_solve_least = start_least;
      end else if (i != 0) begin
        writeout_least += pass.least;
      end
      start_least += pass.least;
    end

    // The refused pass failed its check: T_max + N_max + R exceeds the budget
    if (plan.deadline && plan.faults.size() == 0) begin
      longint time_max = cycles - writeout_least + cycle_slack;
      longint length_max = plan.refused.nominal;
      longint need;
      if (plan.refused.kind == RTM_PASS_SOLVE && last_solve_least >= 0 &&
          time_max - last_solve_least > length_max)
        length_max = time_max - last_solve_least;
      need = time_max + length_max + plan.writeout_after(plan.refused.kind, plan.refused.level);
      rtm_report::check(need > budget,
                        $sformatf("%s: %s at level %0d refused although T <= %0d, N <= %0d and R = %0d fit the budget",
                                  what, rtm_plan::kind_name(plan.refused.kind), plan.refused.level,
                                  time_max, length_max,
                                  plan.writeout_after(plan.refused.kind, plan.refused.level)));
    end

    // With memory that sustains the pass rates
    if (memory_nominal) begin
      longint level1_pass = plan.nominal(RTM_PASS_SOLVE, 1);
      rtm_report::check(budget < job_nominal || !status[RTM_CQS_DEADLINE],
                        $sformatf("%s: no DEADLINE with the budget at or above the nominal job length", what));
      rtm_report::check(cycles <= budget + level1_pass,
                        $sformatf("%s: job within the budget plus one level-1 pass of %0d", what, level1_pass));
    end
  endfunction

  task run();
    forever begin
      @(posedge sys.clk);
      now++;
      if (sys.rst_n !== 1'b1) continue;

      // Note the last write response of the running job
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1 && running.size() > 0) running[0].last_b = now;

      if (sys.desc_fire === 1'b1) on_desc(sys.desc_data);
      if (sys.cmpl_fire === 1'b1) on_cmpl(sys.cmpl_data);
    end
  endtask
endclass
