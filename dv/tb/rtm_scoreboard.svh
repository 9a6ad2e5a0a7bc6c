// Job scoreboard of one context against the reference model

class rtm_scoreboard;
  // A preemption of the running job: the first cycle in which the engine did
  // not work for it and the first in which it did again, counted from job
  // start. Both bounds of each are the same cycle on the taps.
  typedef struct {
    longint leave_low;
    longint leave_high;
    longint back_low;
    longint back_high;
  } preemption_t;

  typedef struct {
    rtm_job job;
    longint start;
    longint last_b;
    longint start_rd_bytes;
    longint start_wr_bytes;
    bit     preempted;
    preemption_t preemptions[$];
    int     modes[$];
    int     empty_preemptions;
    longint empty_cycles;
  } running_t;

  // A SPILL of a done job as the model matched it; kept when the job read
  // it back at once instead of giving up the engine. bytes is the live
  // image, which RESTORE reads back, and written the part of it that SPILL
  // wrote.
  typedef struct {
    int boundary;
    int kind;
    int level;
    int next_level;
    int segments;
    int bytes;
    int written;
    bit kept;
  } spill_t;

  // Context whose queues this scoreboard follows
  int                ctx = 0;

  // Every record pushed: its cycle and outcome
  typedef struct {
    longint at;
    int     outcome;
  } record_event_t;
  record_event_t     record_log[$];

  // Cycle of the last record, and the preemptions and SPILLs of the last job
  longint            last_record_at = 0;
  int                last_preemptions = 0;
  spill_t            last_spills[$];

  // Preemptions in which the other context ran nothing, and their cycles, by tag
  int                empty_by_tag[bit [31:0]];
  longint            empty_cycles_by_tag[bit [31:0]];

  // SPILL writes of the running job since its last preemption, and SPILLs
  // read back at once with no preemption
  bit                spill_open = 0;
  int unsigned       kept_spills = 0;

  // Build options that decide the scratchpad image
  bit                spad_en = 1;
  int                spad_kib = 512;

  // Preemptions of done jobs, and SPILL and RESTORE traffic seen
  int unsigned       preempted_jobs = 0;
  int unsigned       preemptions_seen = 0;
  int unsigned       spills_seen = 0;
  int unsigned       restores_seen = 0;

  // Preemptions of done jobs whose SPILL wrote image bytes, and those that
  // gave up the engine with a live image that was saved already
  int unsigned       spilled_preemptions = 0;
  int unsigned       saved_preemptions = 0;

  // Done jobs preempted after GRAD at a striped coarsest level and then
  // ended without flow, held to their record
  int unsigned       cut_after_grad_jobs = 0;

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
  longint            b_responses_seen = 0;
  int unsigned       jobs_checked = 0;
  int unsigned       done_jobs = 0;
  int unsigned       desc_taken = 0;
  bit [RTM_CMPL_W-1:0] last_record;
  longint            last_job_cycles = 0;
  longint            last_job_response = 0;
  longint            last_rd_bytes = 0;
  longint            last_wr_bytes = 0;

  // Build of the design under test
  int                stages = 32;
  int                line_w = 960;
  int                chain_w = 960;
  bit                tri_en = 1;
  bit                post_en = 1;

  // Memory no slower than the model the deadline bound assumes
  bit                memory_nominal = 0;

  rtm_coverage       cov;
  int unsigned       deadline_jobs = 0;
  int unsigned       budget_jobs = 0;
  longint            clamped_total = 0;
  int unsigned       clamped_jobs = 0;

  // Pass times at the port, and the passes of the last done job
  rtm_pass_log       pass_log;
  rtm_plan           last_plan;
  int unsigned       rule_checks = 0;
  int unsigned       rule_either = 0;
  int unsigned       rule_either_jobs = 0;

  function new(virtual rtm_sys_if sys_bus, virtual rtm_axi_if axi_bus, rtm_axi_mem memory,
               int context_index = 0);
    sys = sys_bus;
    axi = axi_bus;
    mem = memory;
    ctx = context_index;
    pass_log = new(axi_bus, context_index);
  endfunction

  function void set_spad(bit build_spad, int build_spad_kib);
    spad_en = build_spad;
    spad_kib = build_spad_kib;
  endfunction

  // The model keeps a previous-pyramid record and a write log per context.
  // Every call here selects this context and goes back to context 0, which
  // the tests' own model calls use.
  function void select_model();
    rtm_dpi_context(ctx);
  endfunction

  function void release_model();
    rtm_dpi_context(0);
  endfunction

  function string label();
    return $sformatf("context %0d", ctx);
  endfunction

  function bit in_progress();
    return running.size() > 0;
  endfunction

  function bit is_preempted();
    return running.size() > 0 && running[0].preempted;
  endfunction

  function int preemptions();
    return running.size() > 0 ? running[0].preemptions.size() : 0;
  endfunction

  // Image area of a job: A(3) and A(4) of its work buffer when both fit the scratchpad
  function void image_area(rtm_job job, ref bit [31:0] bases[$], ref longint sizes[$]);
    bases.delete();
    sizes.delete();
    if (!spad_en || !rtm_spad_fits(job.width, job.height, spad_kib)) return;
    for (int l = 3; l <= 4; l++) begin
      if (l > job.levels) continue;
      bases.push_back(job.work_base + rtm_work_grad_offset(job.width, job.height, l));
      sizes.push_back(longint'(rtm_image_block_bytes(job.width, job.height, l)));
    end
  endfunction

  // The engine stopped working for the running job in this cycle, as the
  // context monitor sees it on the taps
  function void on_preempt(int mode);
    preemption_t entry;
    if (running.size() == 0 || running[0].preempted) return;
    entry.leave_low = now - running[0].start;
    entry.leave_high = now - running[0].start;
    entry.back_low = -1;
    entry.back_high = -1;
    running[0].preemptions.push_back(entry);
    running[0].modes.push_back(mode);
    running[0].preempted = 1;
    preemptions_seen++;
    spill_open = 0;
    rtm_dpi_log_mark(ctx);
    rtm_report::note($sformatf("%s: %s preempted (%0d) at cycle %0d", label(),
                               running[0].job.describe(), running[0].preemptions.size(), now));
  endfunction

  // The engine works for the job again from this cycle
  function void on_resume();
    int k;
    if (running.size() == 0 || !running[0].preempted) return;
    k = running[0].preemptions.size() - 1;
    running[0].preemptions[k].back_low = now - running[0].start;
    running[0].preemptions[k].back_high = now - running[0].start;
    running[0].preempted = 0;
    rtm_report::note($sformatf("%s: %s resumed at cycle %0d", label(), running[0].job.describe(), now));
  endfunction

  // The preemption that has just closed ran nothing of the other context
  function void on_empty_preemption(longint cycles);
    if (running.size() == 0) return;
    running[0].empty_preemptions += 1;
    running[0].empty_cycles += cycles;
  endfunction

  // Least and most cycles of the job's preemptions ending by cycle `at` from job start
  function longint preempted_low(running_t entry, longint at = -1);
    longint total = 0;
    foreach (entry.preemptions[k]) begin
      preemption_t p = entry.preemptions[k];
      if (p.back_high < 0 || (at >= 0 && p.back_high > at)) continue;
      if (p.back_low > p.leave_high) total += p.back_low - p.leave_high;
    end
    return total;
  endfunction

  function longint preempted_high(running_t entry, longint at = -1);
    longint total = 0;
    foreach (entry.preemptions[k]) begin
      preemption_t p = entry.preemptions[k];
      if (p.back_high < 0 || (at >= 0 && p.back_high > at)) continue;
      total += p.back_high - p.leave_low;
    end
    return total;
  endfunction

  function void set_build(int build_stages, int build_line_w, int build_chain_w, bit build_tri,
                          bit build_post);
    stages = build_stages;
    line_w = build_line_w;
    chain_w = build_chain_w;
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
      select_model();
      mismatches = rtm_dpi_job_check(running[i].job.desc(), record, 1);
      release_model();
      rtm_report::check(mismatches == 0,
                        $sformatf("%s cut by reset: %0d writes outside its buffers",
                                  running[i].job.describe(), mismatches));
    end
    running.delete();
    spill_open = 0;
    pending.delete();
    records.delete();
    record_jobs.delete();
    record_log.delete();
    pass_log.on_reset();
    select_model();
    rtm_dpi_engine_reset();
    release_model();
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
    entry.start_rd_bytes = mem.ctx_rd_bytes[ctx];
    entry.start_wr_bytes = mem.ctx_wr_bytes[ctx];
    entry.preempted = 0;
    entry.empty_preemptions = 0;
    entry.empty_cycles = 0;
    rtm_report::check(taken === entry.job.desc(),
                      $sformatf("descriptor taken for %s equals the settings at its push",
                                entry.job.describe()));
    if (taken !== entry.job.desc())
      $display("  seen     %h\n  expected %h", taken, entry.job.desc());
    if (running.size() > 0)
      rtm_report::fail($sformatf("%s: descriptor of %s taken while %s is in progress", label(),
                                 entry.job.describe(), running[0].job.describe()));
    mem.attr[ctx] = entry.job.attr;
    mem.check_attr[ctx] = 1;
    spill_open = 0;
    running.push_back(entry);
    pass_log.begin_job(now);
    image_area(entry.job, pass_log.image_base, pass_log.image_bytes);
  endfunction

  // Every pushed job completed and every record was read
  function void final_checks();
    rtm_report::check(pending.size() == 0 && running.size() == 0 && records.size() == 0,
                      $sformatf("%s: scoreboard empty at the end: %0d queued, %0d running, %0d unread",
                                label(), pending.size(), running.size(), records.size()));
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

    // A done job resumes before its record, even one that its deadline
    // check ends without flow after a preemption at the boundary after PYR,
    // or after GRAD at a striped coarsest level.
    // A job aborted while preempted ends without resuming.
    if (entry.preempted) begin
      int k = entry.preemptions.size() - 1;
      entry.preemptions[k].back_low = elapsed;
      entry.preemptions[k].back_high = elapsed;
      if (outcome_of(record) == RTM_OUT_DONE)
        rtm_report::fail($sformatf("%s: %s done while preempted since cycle %0d on the taps",
                                   label(), entry.job.describe(),
                                   entry.start + entry.preemptions[k].leave_high));
    end
    rtm_report::check(record[RTM_CMPL_TAG_LSB+:32] == entry.job.tag,
                      $sformatf("record tag 0x%0h belongs to %s", record[RTM_CMPL_TAG_LSB+:32],
                                entry.job.describe()));

    // Decide the deadline from the port, then compare every write and every
    // record field but cycles with the model refused where the engine refused
    pass_log.active = 0;
    select_model();
    if (outcome_of(record) == RTM_OUT_DONE)
      mismatches = time_job(entry, record, elapsed);
    else
      mismatches = rtm_dpi_job_check(entry.job.desc(), record, int'(verbose_check));
    rtm_report::check(mismatches == 0,
                      $sformatf("model check of %s (outcome %0d, error 0x%02h): %0d mismatches",
                                entry.job.describe(), outcome_of(record), err_code_of(record),
                                mismatches));

    last_spills.delete();
    last_preemptions = entry.preemptions.size();
    empty_by_tag[entry.job.tag] = entry.empty_preemptions;
    empty_cycles_by_tag[entry.job.tag] = entry.empty_cycles;
    last_record_at = now;
    record_log.push_back('{now, outcome_of(record)});
    if (outcome_of(record) == RTM_OUT_DONE) check_spills(entry, record);
    release_model();

    // Check the counters of a done record against the bus
    last_rd_bytes = mem.ctx_rd_bytes[ctx] - entry.start_rd_bytes;
    last_wr_bytes = mem.ctx_wr_bytes[ctx] - entry.start_wr_bytes;
    check_preemptions(entry, record, elapsed);
    if (outcome_of(record) == RTM_OUT_DONE) begin
      rtm_report::check(longint'(record[RTM_CMPL_RD_BYTES_LSB+:32]) == last_rd_bytes &&
                        longint'(record[RTM_CMPL_WR_BYTES_LSB+:32]) == last_wr_bytes,
                        $sformatf("%s byte counts %0d read, %0d written; bus shows %0d and %0d",
                                  entry.job.describe(), record[RTM_CMPL_RD_BYTES_LSB+:32],
                                  record[RTM_CMPL_WR_BYTES_LSB+:32], last_rd_bytes, last_wr_bytes));
    end
    check_error_code(entry.job, record);
    if (outcome_of(record) == RTM_OUT_DONE) check_bound(entry.job, record);
    cov.sample_outcome(outcome_of(record), record[RTM_CMPL_STATUS_LSB+:32]);
    if (record[RTM_CMPL_CLAMPED_LSB+:32] != 0) begin
      clamped_jobs++;
      clamped_total += longint'(record[RTM_CMPL_CLAMPED_LSB+:32]);
    end
    rtm_report::note($sformatf("completed %s: outcome %0d, error 0x%02h, %0d cycles, CQ_STATUS 0x%08h, passes 0x%08h, clamped %0d",
                               entry.job.describe(), outcome_of(record), err_code_of(record), cycles,
                               record[RTM_CMPL_STATUS_LSB+:32], record[RTM_CMPL_PASSES_LSB+:32],
                               record[RTM_CMPL_CLAMPED_LSB+:32]));
    if (outcome_of(record) == RTM_OUT_DONE) done_jobs++;
    last_record = record;
    last_job_cycles = elapsed;
    last_job_response = entry.last_b - entry.start;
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
    cov.sample_descriptor_error(expected);
  endfunction

  // Deadline check the engine refused at, from the record: the check of the
  // model list at the level and pass count of DL_LEVEL and DL_PASS whose
  // traffic matches the port. 0 without DEADLINE, -1 when none matches.
  function int refused_check(rtm_job job, rtm_plan full, bit [RTM_CMPL_W-1:0] record,
                             output rtm_plan actual);
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    int level = int'(status[RTM_CQS_DL_LEVEL_LSB+:3]);
    int count = 0;
    actual = full;
    if (!status[RTM_CQS_DEADLINE]) return 0;
    for (int k = 1; k < full.passes.size(); k++) begin
      rtm_pass_t pass = full.passes[k];
      if (pass.level == level && count == int'(status[RTM_CQS_DL_PASS_LSB+:8])) begin
        rtm_plan candidate = new(stages, job, chain_w);
        candidate.set_spad(full.spad_en, full.spad_kib);
        if (candidate.from_model(k) && candidate.deadline && candidate.dl_level == level &&
            candidate.dl_pass == count && candidate.passes.size() > 0) begin
          rtm_pass_t copy[$] = candidate.passes;
          if (pass_log.split(copy) == "") begin
            actual = candidate;
            return k;
          end
        end
      end
      if (pass.level == level &&
          pass.kind inside {RTM_PASS_SOLVE0, RTM_PASS_SOLVE, RTM_PASS_FINAL})
        count++;
    end
    return -1;
  endfunction

  // Decide at every deadline check of a done job, from the pass times at the
  // port and the rule of the interface specification (section Deadline),
  // whether the pass had to launch, had to be refused, or was within the
  // margin where either is right. Then check the job against the model,
  // refused where the engine refused. Returns the model's mismatches.
  function int time_job(running_t entry, bit [RTM_CMPL_W-1:0] record, longint elapsed);
    rtm_job job = entry.job;
    rtm_plan full = new(stages, job, chain_w);
    rtm_plan actual;
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    longint budget = longint'(job.budget);
    int refused;
    int last_check;
    int either = 0;
    int expected = 0;
    string problem;
    string what;

    full.set_spad(spad_en, spad_kib);
    if (!full.from_model(0)) begin
      rtm_report::fail($sformatf("%s: model run for the pass list failed", job.describe()));
      return rtm_dpi_job_check(job.desc(), record, int'(verbose_check));
    end
    refused = refused_check(job, full, record, actual);
    if (refused < 0) begin
      rtm_report::fail($sformatf("%s: DL_LEVEL %0d and DL_PASS %0d match no deadline check of the model list %s",
                                 job.describe(), status[RTM_CQS_DL_LEVEL_LSB+:3],
                                 status[RTM_CQS_DL_PASS_LSB+:8], full.describe()));
      return rtm_dpi_job_check(job.desc(), record, int'(verbose_check));
    end
    if (refused > 0) actual.refused = full.passes[refused];
    last_plan = actual;

    // Split the port traffic into passes and bound their times
    problem = pass_log.split(actual.passes);
    rtm_report::check(problem == "",
                      $sformatf("%s: port traffic splits into the passes %s (%s)", job.describe(),
                                actual.describe(), problem == "" ? "every beat placed" : problem));
    if (problem != "") return rtm_dpi_job_check_at(job.desc(), record, refused, int'(verbose_check));
    actual.bound_times(elapsed);
    for (int i = 1; i < actual.passes.size(); i++) begin
      rtm_pass_t previous = actual.passes[i-1];
      rtm_pass_t pass = actual.passes[i];
      longint previous_last = previous.last_read > previous.last_response ? previous.last_read :
          previous.last_response;
      if (pass.first_request >= 0 && previous_last >= 0)
        rtm_report::check(pass.first_request > previous_last,
                          $sformatf("%s: %s%0d requests at cycle %0d, after the last response of %s%0d at %0d",
                                    job.describe(), rtm_plan::kind_name(pass.kind), pass.level,
                                    pass.first_request, rtm_plan::kind_name(previous.kind),
                                    previous.level, previous_last));
    end

    if (budget == 0 || status[RTM_CQS_SEQ_START]) begin
      rtm_report::check(!status[RTM_CQS_DEADLINE],
                        $sformatf("%s: no DEADLINE without a budget or in a sequence start (CQ_STATUS 0x%08h)",
                                  job.describe(), status));
      return rtm_dpi_job_check_at(job.desc(), record, refused, int'(verbose_check));
    end

    // Apply the rule at every check up to the refusal
    what = $sformatf("%s budget %0d, %0d cycles, passes %s", job.describe(), budget,
                     record[RTM_CMPL_CYCLES_LSB+:32], actual.describe());
    last_check = refused > 0 ? refused : full.passes.size() - 1;
    for (int i = 1; i <= last_check; i++) begin
      rtm_pass_t pass = full.passes[i];
      longint wall_low = actual.passes[i-1].end_low;
      longint wall_high = i < actual.passes.size() ? actual.passes[i].start_high : elapsed;
      longint time_low = wall_low - preempted_high(entry, wall_low) - cycle_slack;
      longint time_high = wall_high - preempted_low(entry, wall_high) + cycle_slack;
      longint length_low = pass.nominal;
      longint length_high = pass.nominal;
      longint writeout = actual.writeout_after(pass.kind, pass.level) +
          actual.image_reserve(pass.kind, pass.level);
      longint sum_low, sum_high;
      rtm_rule_e rule;
      string step;

      // The last pass of the same kind at the same level raises N
      for (int j = i - 1; j >= 1; j--) begin
        if (full.passes[j].kind == pass.kind && full.passes[j].level == pass.level) begin
          if (actual.length_low(j) - cycle_slack > length_low)
            length_low = actual.length_low(j) - cycle_slack;
          if (actual.length_high(j) + cycle_slack > length_high)
            length_high = actual.length_high(j) + cycle_slack;
          break;
        end
      end
      sum_low = time_low + length_low + writeout;
      sum_high = time_high + length_high + writeout;
      if (sum_high <= budget) rule = RTM_RULE_LAUNCH;
      else if (sum_low > budget) rule = RTM_RULE_REFUSE;
      else rule = RTM_RULE_EITHER;
      if (rule == RTM_RULE_REFUSE && expected == 0) expected = i;
      step = $sformatf("check %0d, %s%0d: T %0d to %0d, N %0d to %0d, R and S %0d, sum %0d to %0d",
                       i, rtm_plan::kind_name(pass.kind), pass.level, time_low, time_high,
                       length_low, length_high, writeout, sum_low, sum_high);
      rule_checks++;
      if (rule == RTM_RULE_EITHER) begin
        either++;
        rule_either++;
        rtm_report::note($sformatf("deadline rule: %s: %s is within the margin, launch or refusal accepted",
                                   what, step));
      end
      if (i < refused || refused == 0)
        rtm_report::check(rule != RTM_RULE_REFUSE,
                          $sformatf("%s: launched at %s, which the rule refuses", what, step));
      else
        rtm_report::check(rule != RTM_RULE_LAUNCH,
                          $sformatf("%s: refused at %s, which the rule launches", what, step));
    end
    if (either > 0) rule_either_jobs++;
    rtm_report::note($sformatf("deadline rule: %s: %0d checks, %0d within the margin, refusal expected at %s, engine %s",
                               what, last_check, either,
                               expected > 0 ? $sformatf("check %0d", expected) : "none",
                               refused > 0 ? $sformatf("check %0d", refused) : "none"));
    return rtm_dpi_job_check_at(job.desc(), record, refused, int'(verbose_check));
  endfunction

  // Deadline bound and record fields of a done job
  function void check_bound(rtm_job job, bit [RTM_CMPL_W-1:0] record);
    rtm_plan plan = new(stages, job, chain_w);
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    longint cycles = longint'(record[RTM_CMPL_CYCLES_LSB+:32]);
    longint budget = longint'(job.budget);
    longint job_nominal = plan.job_nominal();
    string what;

    if (last_plan != null && last_plan.job.tag == job.tag) cov.sample_plan(last_plan, status);
    if (status[RTM_CQS_DEADLINE]) deadline_jobs++;
    if (budget == 0 || status[RTM_CQS_SEQ_START]) return;
    budget_jobs++;
    what = $sformatf("%s budget %0d, nominal job %0d, %0d cycles", job.describe(), budget,
                     job_nominal, cycles);

    // With memory that sustains the pass rates
    if (memory_nominal) begin
      longint allowed = plan.overrun_limit();
      rtm_report::check(budget < job_nominal || !status[RTM_CQS_DEADLINE],
                        $sformatf("%s: no DEADLINE with the budget at or above the nominal job length", what));
      rtm_report::check(cycles <= budget + allowed,
                        $sformatf({"%s: job within the budget plus %0d, the longer of PYR and ",
                                   "the longest level-1 pass"}, what, allowed));
    end
  endfunction

  // One clock edge, called by the environment after the memory's
  function void step();
    now++;
    if (sys.rst_n !== 1'b1) return;

    // Mark a SPILL that the job reads back while it still holds the engine;
    // its write beats are all logged, since a RESTORE follows the SPILL's
    // last write response
    if (running.size() > 0 && axi.arvalid === 1'b1 && axi.arready === 1'b1 &&
        int'(axi.arid[RTM_AXI_ID_CTX_BIT]) == ctx && pass_log.in_image(axi.araddr) && spill_open) begin
      spill_open = 0;
      kept_spills++;
      rtm_dpi_log_restore(ctx);
      rtm_report::note($sformatf("%s: %s reads its SPILL back at cycle %0d with no preemption",
                                 label(), running[0].job.describe(), now));
    end
    if (running.size() > 0 && axi.awvalid === 1'b1 && axi.awready === 1'b1 &&
        int'(axi.awid[RTM_AXI_ID_CTX_BIT]) == ctx && pass_log.in_image(axi.awaddr))
      spill_open = 1;

    // Note the last write response of the running job. The memory counts
    // the responses of open bursts only, so a stray never moves it.
    if (mem.ctx_b_responses[ctx] != b_responses_seen) begin
      b_responses_seen = mem.ctx_b_responses[ctx];
      if (running.size() > 0) running[0].last_b = now;
    end
    pass_log.sample(now);

    if (sys.desc_fire[ctx] === 1'b1) on_desc(sys.desc_data[ctx*RTM_DESC_W+:RTM_DESC_W]);
    if (sys.cmpl_fire[ctx] === 1'b1) on_cmpl(sys.cmpl_data[ctx*RTM_CMPL_W+:RTM_CMPL_W]);
  endfunction

  // A done job preempted at the boundary after its last pass, PYR or GRAD
  // at a striped coarsest level, and then ended without flow by the deadline
  // check that follows the preemption
  function bit cut_after_preemption(running_t entry, bit [31:0] status);
    rtm_pass_t final_pass;
    int coarsest = entry.job.levels;
    if (entry.preemptions.size() == 0 || !status[RTM_CQS_DEADLINE] || !status[RTM_CQS_NO_FLOW])
      return 0;
    if (last_plan == null || last_plan.job.tag != entry.job.tag || last_plan.passes.size() == 0)
      return 0;
    final_pass = last_plan.passes[$];
    if (last_plan.passes.size() == 2) begin
      if (final_pass.kind != RTM_PASS_GRAD || final_pass.level != coarsest ||
          !last_plan.striped(coarsest))
        return 0;
    end else if (last_plan.passes.size() != 1) begin
      return 0;
    end

    // Take only a last preemption that left once that pass had ended, not
    // one after PYR that GRAD followed
    return entry.preemptions[$].leave_high + cycle_slack >= final_pass.end_low;
  endfunction

  // Preemption fields of a record against the preemptions on the taps, both
  // exact for a done record. CQ_CYCLES plus CQ_PREEMPT_CYCLES of a done
  // record must be the time to the job's last write response within the
  // slack, or to the record for a job that cut_after_preemption selects.
  function void check_preemptions(running_t entry, bit [RTM_CMPL_W-1:0] record, longint elapsed);
    int seen = entry.preemptions.size();
    longint count = longint'(record[RTM_CMPL_PREEMPTS_LSB+:32]);
    longint preempt_cycles = longint'(record[RTM_CMPL_PREEMPT_CYCLES_LSB+:32]);
    longint cycles = longint'(record[RTM_CMPL_CYCLES_LSB+:32]);
    longint away = preempted_low(entry);
    longint last_b = entry.last_b - entry.start;
    longint job_time = cycles + preempt_cycles;
    bit [31:0] status = record[RTM_CMPL_STATUS_LSB+:32];
    bit planned = last_plan != null && last_plan.job.tag == entry.job.tag &&
        last_plan.passes.size() > 0;
    string what = $sformatf("%s: %s", label(), entry.job.describe());

    rtm_report::check(count == seen,
                      $sformatf("%s: CQ_PREEMPTS %0d, the taps show %0d preemptions (%0d of them with nothing of the other context)",
                                what, count, seen, entry.empty_preemptions));
    if (outcome_of(record) != RTM_OUT_DONE) return;
    if (seen > 0) preempted_jobs++;
    rtm_report::check(preempt_cycles == away,
                      $sformatf("%s: CQ_PREEMPT_CYCLES %0d, the taps show %0d cycles over %0d preemptions",
                                what, preempt_cycles, away, seen));
    if (seen > 0)
      rtm_report::note($sformatf("%s: CQ_PREEMPTS %0d and CQ_PREEMPT_CYCLES %0d, the taps show %0d and %0d",
                                 what, count, preempt_cycles, seen, away));

    // Preempted after its last pass and ended without flow: the time runs to the record
    if (cut_after_preemption(entry, status)) begin
      rtm_pass_t final_pass = last_plan.passes[$];
      string after = $sformatf("%s%0d", rtm_plan::kind_name(final_pass.kind), final_pass.level);
      if (final_pass.kind == RTM_PASS_GRAD) cut_after_grad_jobs++;
      rtm_report::note($sformatf("%s: preempted after %s and ended without flow, CQ_CYCLES plus CQ_PREEMPT_CYCLES run to the record",
                                 what, after));
      rtm_report::check(job_time >= elapsed - cycle_slack && job_time <= elapsed + cycle_slack,
                        $sformatf("%s: CQ_CYCLES %0d plus CQ_PREEMPT_CYCLES %0d is %0d, the record came %0d cycles after the take (preempted after %s, ended without flow)",
                                  what, cycles, preempt_cycles, job_time, elapsed, after));
      return;
    end

    // A last pass that writes only the scratchpad ends out of sight of the
    // port, so only its bounds are known there
    if (planned && last_plan.passes[$].wr_beats == 0) begin
      rtm_pass_t final_pass = last_plan.passes[$];
      rtm_report::note($sformatf("%s: last pass %s%0d writes only the scratchpad, CQ_CYCLES bounded by its end at %0d and the record at %0d",
                                 what, rtm_plan::kind_name(final_pass.kind), final_pass.level,
                                 final_pass.end_low, elapsed));
      rtm_report::check(job_time >= final_pass.end_low - cycle_slack &&
                        job_time <= elapsed + cycle_slack,
                        $sformatf("%s: CQ_CYCLES %0d plus CQ_PREEMPT_CYCLES %0d within [%0d, %0d]",
                                  what, cycles, preempt_cycles, final_pass.end_low, elapsed));
      return;
    end
    rtm_report::check(job_time >= last_b - cycle_slack && job_time <= last_b + cycle_slack,
                      $sformatf("%s: CQ_CYCLES %0d plus CQ_PREEMPT_CYCLES %0d is %0d, the last write response came %0d cycles after the take (record at %0d)",
                                what, cycles, preempt_cycles, job_time, last_b, elapsed));
  endfunction

  // SPILLs that the model matched to the job's preemptions, and those read
  // back at once, against the image traffic at the port; the model is selected
  function void check_spills(running_t entry, bit [RTM_CMPL_W-1:0] record);
    int count = rtm_dpi_spill_count();
    int preemption = 0;
    longint spilled = 0;
    longint restored = 0;
    if (entry.preemptions.size() == 0 && count == 0 && pass_log.copy_write_beats == 0 &&
        pass_log.copy_read_beats == 0)
      return;
    for (int k = 0; k < count; k++) begin
      int boundary, kind, level, next_level, segments, bytes;
      int written = rtm_dpi_spill_written(k);
      bit kept = rtm_dpi_spill_kept(k) != 0;
      bit striped;
      rtm_dpi_spill_info(k, boundary, kind, level, next_level, segments, bytes);
      last_spills.push_back('{boundary, kind, level, next_level, segments, bytes, written, kept});
      striped = chain_w > 0 && level >= 1 && rtm_build::striped(rtm_level_width(entry.job.width, level));
      spilled += written;
      restored += bytes;
      if (kept) begin
        rtm_report::note($sformatf("%s: %s SPILL read back at once after pass %0d (%s%0d), before level %0d, image segments 0x%0h, %0d of its %0d bytes written",
                                   label(), entry.job.describe(), boundary,
                                   rtm_plan::kind_name(kind), level, next_level, segments, written,
                                   bytes));
        continue;
      end
      cov.sample_preemption(preemption < entry.modes.size() ? entry.modes[preemption] : -1, kind,
                            level, striped, segments, bytes == 0 ? -1 : written == bytes ? 2 :
                            written > 0 ? 1 : 0);
      preemption++;
      if (written > 0) spilled_preemptions++;
      else if (bytes > 0) saved_preemptions++;
      rtm_report::note($sformatf("%s: %s preemption %0d after pass %0d (%s%0d), before level %0d, image segments 0x%0h, %0d of its %0d bytes written",
                                 label(), entry.job.describe(), preemption, boundary,
                                 rtm_plan::kind_name(kind), level, next_level, segments, written,
                                 bytes));
    end
    rtm_report::check(preemption == entry.preemptions.size(),
                      $sformatf("%s: %s: the model matched %0d SPILLs or empty images to the %0d preemptions seen",
                                label(), entry.job.describe(), preemption,
                                entry.preemptions.size()));
    if (pass_log.copy_write_beats > 0) spills_seen++;
    if (pass_log.copy_read_beats > 0) restores_seen++;
    cov.sample_copies(pass_log.copy_write_beats > 0, pass_log.copy_read_beats > 0);
    rtm_report::check(pass_log.copy_write_beats * RTM_BEAT_BYTES == spilled &&
                      pass_log.copy_read_beats * RTM_BEAT_BYTES == restored,
                      $sformatf("%s: %s: SPILL wrote %0d and RESTORE read %0d image bytes at the port, the saved flags give %0d and the live images hold %0d",
                                label(), entry.job.describe(),
                                pass_log.copy_write_beats * RTM_BEAT_BYTES,
                                pass_log.copy_read_beats * RTM_BEAT_BYTES, spilled, restored));
  endfunction
endclass
