// Constrained-random jobs and disturbances

class rtm_test_random extends rtm_test;
  typedef enum int {EventNone, EventAbort, EventReset, EventAxiError, EventFill, EventStray} event_e;

  typedef struct {
    bit [31:0] base;
    int        width;
    int        height;
    int        levels;
  } pyramid_t;

  int unsigned seed;
  int unsigned largest_size = 7;
  int unsigned fill_size = 3;
  int unsigned job_count = 60;
  int unsigned event_pct = 50;
  longint      cycle_limit = 2_000_000;

  // Pyramids of the last jobs that completed as done, newest first
  pyramid_t    recent[$];
  int unsigned jobs_run = 0;
  int unsigned events_run[6];
  bit          monitor_on = 0;
  int unsigned monitor_reads = 0;
  string       next_motion = "";

  function new(rtm_env test_env, string test_name);
    string digits;
    super.new(test_env);
    name = test_name;
    digits = test_name.substr(test_name.len() - 1, test_name.len() - 1);
    for (int i = test_name.len() - 1; i >= 0 && test_name[i] >= "0" && test_name[i] <= "9"; i--)
      digits = test_name.substr(i, test_name.len() - 1);
    seed = digits.atoi();
    if (test_name.len() >= 12 && test_name.substr(0, 11) == "random_small") begin
      largest_size = 4;
      job_count = 40;
      cycle_limit = 1_000_000;
    end
  endfunction

  // Pick "random_<seed>" and "random_small_<seed>"
  static function string match(string test_name);
    int first = 7;
    if (test_name.len() >= 13 && test_name.substr(0, 12) == "random_small_") first = 13;
    else if (!(test_name.len() >= 8 && test_name.substr(0, 6) == "random_")) return "<no random test>";
    for (int i = first; i < test_name.len(); i++)
      if (test_name[i] < "0" || test_name[i] > "9") return "<no random test>";
    return test_name;
  endfunction

  // Memory behaviour of the whole run, within the required memory model
  function void draw_memory();
    int unsigned latencies[3] = '{8, 60, 200};
    int unsigned stalls[4] = '{0, 10, 20, 30};
    int unsigned interleaves[3] = '{0, 50, 100};
    env.mem.lat_max = latencies[$urandom_range(0, 2)];
    env.mem.lat_min = $urandom_range(1, env.mem.lat_max / 2 + 1);
    env.mem.stall_pct = stalls[$urandom_range(0, 3)];
    env.mem.interleave_pct = interleaves[$urandom_range(0, 2)];
    env.sb.memory_nominal = env.mem.lat_max <= 200 && env.mem.stall_pct <= 30;
    rtm_report::note($sformatf("%s: seed %0d: memory latency %0d to %0d cycles, %0d%% stalls, %0d%% read interleave", name,
                    seed, env.mem.lat_min, env.mem.lat_max, env.mem.stall_pct, env.mem.interleave_pct));
  endfunction

  // A fresh buffer, sometimes placed so that its first row crosses a 4 KiB page
  function bit [31:0] place(int unsigned bytes, int unsigned row_bytes);
    bit [31:0] base = env.alloc(bytes + 8192);
    if (row_bytes > 32 && $urandom_range(0, 2) == 0) begin
      int unsigned back = 32 * $urandom_range(1, (row_bytes - 1) / 32);
      base = ((base + 32'hFFF) & ~32'hFFF) + 32'h1000 - back;
    end
    return base;
  endfunction

  function void load(string motion, int width, int height, int frame, bit [31:0] base,
                     bit [31:0] stride);
    string path = $sformatf("%s/random/%s_%0dx%0d_f%0d.raw", env.cases_dir, motion, width, height,
                            frame);
    int status = rtm_dpi_case_frame(path, base, stride, width, height);
    rtm_report::check(status == 0, $sformatf("load %s at 0x%08h (status %0d)", path, base, status));
  endfunction

  // A frame in memory with a padded stride
  function bit [31:0] frame_at(string motion, int width, int height, int frame,
                               output bit [31:0] stride);
    bit [31:0] base;
    stride = rtm_luma_stride(width) + 32 * $urandom_range(0, 3);
    base = place(stride * height, 2 * width);
    load(motion, width, height, frame, base, stride);
    return base;
  endfunction

  function bit [31:0] preloaded(string motion, int width, int height, int levels, int frame);
    bit [31:0] stride;
    bit [31:0] level0 = frame_at(motion, width, height, frame, stride);
    bit [31:0] pyr = place(rtm_pyramid_bytes(width, height, levels), 2 * width);
    env.preload_pyramid(level0, stride, width, height, levels, pyr);
    return pyr;
  endfunction

  function bit fits(pyramid_t entry, rtm_job job);
    return entry.width == job.width && entry.height == job.height && entry.levels >= job.levels;
  endfunction

  // Draw one job and place its buffers and pictures
  function rtm_job_random draw_job(string label, int unsigned largest, bit allow_invalid = 1);
    rtm_job_random job = new(label);
    int width1, height1, frame;
    rtm_plan plan;
    longint nominal;

    job.set_build(env.stages, env.line_w, env.tri_en, env.post_en);
    job.largest_size = largest;
    job.force_motion = next_motion;
    if (!allow_invalid || next_motion != "") job.invalid_pct = 0;
    if (!job.randomize()) rtm_report::fail({label, ": randomize failed"});
    job.tag = env.new_tag();

    // A chained job continues the sequence of the last done job
    if (job.start_kind == rtm_job_random::StartChained && recent.size() > 0) begin
      job.width = recent[0].width;
      job.height = recent[0].height;
      job.levels = $urandom_range(1, recent[0].levels);
    end
    width1 = rtm_level_width(job.width, 1);
    height1 = rtm_level_height(job.height, 1);
    frame = job.three_frame ? 2 : 1;

    // Input frame, pyramid, work buffer and output planes
    job.in_base = frame_at(job.motion, job.width, job.height, frame, job.in_stride);
    job.pyr_base = place(rtm_pyramid_bytes(job.width, job.height, 4), 2 * width1);
    job.work_base = place(rtm_work_bytes(job.width, job.height, 4), 8 * width1);
    job.flow_stride = rtm_flow_stride(width1) + 32 * $urandom_range(0, 2);
    job.flow_base = place(job.flow_stride * height1, 4 * width1);
    job.conf_stride = rtm_round_up32(width1) + 32 * $urandom_range(0, 2);
    job.conf_base = place(job.conf_stride * height1, width1);

    // Previous pyramids
    case (job.start_kind)
      rtm_job_random::StartChained: begin
        job.flags = 0;
        if (recent.size() > 0 && fits(recent[0], job)) job.prev_base = recent[0].base;
        else job.prev_base = place(rtm_pyramid_bytes(job.width, job.height, 4), 64);
        if (recent.size() > 1 && fits(recent[1], job)) job.prev2_base = recent[1].base;
        else job.prev2_base = place(rtm_pyramid_bytes(job.width, job.height, 4), 64);
      end
      rtm_job_random::StartFlagged: begin
        job.flags = 2'b1 << RTM_FLAG_SEQ_START;
        job.prev_base = place(rtm_pyramid_bytes(job.width, job.height, 4), 64);
        job.prev2_base = place(rtm_pyramid_bytes(job.width, job.height, 4), 64);
      end
      default: begin
        job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
        job.prev_base = preloaded(job.motion, job.width, job.height, job.levels, frame - 1);
        if (job.three_frame) job.prev2_base = preloaded(job.motion, job.width, job.height, job.levels, 0);
        else job.prev2_base = 32'h20 * $urandom_range(0, 1023);
      end
    endcase

    // Budget from the nominal length of the job
    plan = new(env.stages, job, env.chain_w);
    nominal = plan.job_nominal();
    case (job.budget_kind)
      rtm_job_random::BudgetTight: begin
        case ($urandom_range(0, 4))
          0: job.budget = 1;
          1: job.budget = 32'(plan.nominal(RTM_PASS_PYR, 0) + $urandom_range(0, 4000));
          2: begin
            // Cut among the level-1 passes
            longint solve_length = plan.nominal(RTM_PASS_SOLVE, 1);
            int passes = job.caps[0] > 1 ? $urandom_range(1, int'(job.caps[0]) - 1) : 1;
            longint cut = nominal - passes * solve_length + $urandom_range(0, int'(solve_length));
            job.budget = 32'(cut > 1 ? cut : 1);
          end
          default: job.budget = 32'($urandom_range(1, int'(nominal * 8 / 10)));
        endcase
      end
      rtm_job_random::BudgetGenerous: job.budget = 32'(nominal + $urandom_range(0, int'(nominal / 2)));
      default: job.budget = 0;
    endcase

    if (allow_invalid) job.apply_faults();
    return job;
  endfunction

  // Job timeout from its nominal length
  function int unsigned timeout_of(rtm_job job);
    rtm_plan plan = new(env.stages, job, env.chain_w);
    if (job.width == 0 || job.height == 0 || job.width > 2 * env.line_w || job.levels < 1 ||
        job.levels > 4)
      return 20_000;
    return 50_000 + 4 * int'(plan.job_nominal());
  endfunction

  function void note_done(rtm_job job, int outcome);
    pyramid_t entry;
    if (outcome != RTM_OUT_DONE) begin
      recent.delete();
      return;
    end
    entry.base = job.pyr_base;
    entry.width = job.width;
    entry.height = job.height;
    entry.levels = job.levels;
    recent.push_front(entry);
    if (recent.size() > 2) void'(recent.pop_back());
  endfunction

  task announce(rtm_job_random job, event_e what);
    phase($sformatf("job %0d tag 0x%0h event %s: %s (expected error 0x%02h)", jobs_run, job.tag,
                    what.name(), job.settings(), job.expected_error()));
  endtask

  // Pop one record and check it; returns the outcome
  task collect(rtm_job job, int unsigned timeout, output int outcome);
    bit [RTM_CMPL_W-1:0] record;
    env.wait_records(1, timeout, job.describe());
    if (env.sb.records.size() == 0) begin
      outcome = -1;
      return;
    end
    env.pop_record(record);
    outcome = rtm_scoreboard::outcome_of(record);
    rtm_report::check_eq(record[RTM_CMPL_TAG_LSB+:32], job.tag, {job.describe(), " record tag"});
  endtask

  // After an error record: check the held error, then clear it
  task clear_error(int code, int channel, bit [1:0] resp, bit [31:0] addr, string what);
    bit [31:0] status;
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_HALTED] && !status[RTM_STATUS_BUSY],
                      $sformatf("%s: halted after the error (STATUS 0x%08h)", what, status));
    env.apb.read_check(RTM_REG_ERR_STATUS,
                       (32'd1 << RTM_ERR_VALID_BIT) | (32'(channel) << RTM_ERR_CHANNEL_LSB) |
                           (32'(resp) << RTM_ERR_RESP_LSB) | 32'(code),
                       {what, ": ERR_STATUS"});
    env.apb.read_check(RTM_REG_ERR_ADDR, addr, {what, ": ERR_ADDR"});
    env.apb.write(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_ERROR);
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
    env.apb.read_check(RTM_REG_ERR_STATUS, 0, {what, ": ERR_STATUS cleared"});
    env.read_status(status);
    rtm_report::check(!status[RTM_STATUS_HALTED],
                      $sformatf("%s: halt left (STATUS 0x%08h)", what, status));
    if (code >= RTM_ERR_AXI_READ) env.sb.cov.sample_axi_error(code, channel);
  endtask

  // Wait until the memory has read bursts in flight or the job has ended
  task wait_some(int unsigned least, int unsigned most);
    env.wait_cycles($urandom_range(least, most));
  endtask

  // Background reads of status and counters while jobs run
  task monitor();
    bit [31:0] status, raw, enable, irq_status, raw_again, tag, cycles;
    int held_before, held_after;
    bit [31:0] head_before;
    forever begin
      env.wait_cycles($urandom_range(40, 400));
      if (!monitor_on) continue;
      held_before = env.sb.records.size();
      head_before = held_before > 0 ? env.sb.records[0][RTM_CMPL_TAG_LSB+:32] : 0;
      env.read_status(status);
      if (!monitor_on) continue;
      held_after = env.sb.records.size();
      monitor_reads++;
      env.sb.cov.sample_queue(int'(status[RTM_STATUS_DQ_COUNT_LSB+:4]), 0);
      rtm_report::check(status[31:12] == 0 && status[RTM_STATUS_DQ_COUNT_LSB+:4] <= RTM_DQ_DEPTH &&
                        status[RTM_STATUS_CQ_COUNT_LSB+:4] <= 8,
                        $sformatf("STATUS 0x%08h read while running has legal counts", status));
      if (!env.popping)
        rtm_report::check(int'(status[RTM_STATUS_CQ_COUNT_LSB+:4]) >= (held_before < held_after ? held_before : held_after) &&
                          int'(status[RTM_STATUS_CQ_COUNT_LSB+:4]) <= (held_before > held_after ? held_before : held_after) + 1,
                          $sformatf("STATUS.CQ_COUNT %0d against %0d to %0d records pushed and unread",
                                    status[RTM_STATUS_CQ_COUNT_LSB+:4], held_before, held_after));

      // Head record tag and cycle count while nothing pops
      if (!env.popping && held_before == held_after) begin
        bit [31:0] cycles_before = held_before > 0 ? env.sb.records[0][RTM_CMPL_CYCLES_LSB+:32] : 0;
        env.apb.read(RTM_REG_CQ_TAG, tag);
        env.apb.read(RTM_REG_CQ_CYCLES, cycles);
        if (monitor_on && !env.popping && env.sb.records.size() == held_before &&
            (held_before == 0 || env.sb.records[0][RTM_CMPL_TAG_LSB+:32] == head_before))
          rtm_report::check(tag == head_before && cycles == cycles_before,
                            $sformatf("CQ_TAG 0x%0h and CQ_CYCLES %0d read while running, head record 0x%0h with %0d cycles",
                                      tag, cycles, head_before, cycles_before));
      end

      // Interrupt status against raw and enable
      env.apb.read(RTM_REG_IRQ_RAW, raw);
      env.apb.read(RTM_REG_IRQ_EN, enable);
      env.apb.read(RTM_REG_IRQ_STATUS, irq_status);
      env.apb.read(RTM_REG_IRQ_RAW, raw_again);
      if (monitor_on && raw == raw_again)
        rtm_report::check(irq_status == (raw & enable),
                          $sformatf("IRQ_STATUS 0x%02h is IRQ_RAW 0x%02h and IRQ_EN 0x%02h", irq_status,
                                    raw, enable));
    end
  endtask

  // Run one job with an optional disturbance
  task run_one(event_e what);
    rtm_job_random job;
    int outcome;
    int expected;
    int unsigned timeout;
    bit [31:0] status;

    job = draw_job($sformatf("random %0d", jobs_run), largest_size, what != EventAbort &&
                   what != EventReset && what != EventAxiError);
    if (what == EventFill) begin
      job.fault = rtm_job_random::FaultAlpha;
      job.apply_faults();
    end
    expected = job.expected_error();
    timeout = timeout_of(job);
    announce(job, what);
    events_run[int'(what)]++;

    case (what)
      EventAbort: begin
        env.submit(job);
        wait_some(100, timeout / 6 + 200);
        phase($sformatf("abort at cycle %0d", env.sb.now));
        env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ABORT);
        wait_drained(20_000, "abort");
        env.sb.drop_pending();
        env.read_status(status);
        rtm_report::check_eq(status[RTM_STATUS_DQ_COUNT_LSB+:4], 0, "descriptor queue empty after the abort");
        collect(job, 2000, outcome);
        rtm_report::check(outcome == RTM_OUT_ABORTED || outcome == RTM_OUT_DONE,
                          $sformatf("%s: aborted, or done before the abort (outcome %0d)", job.describe(), outcome));
        // An abort that found no job still clears the pyramid record
        if (outcome == RTM_OUT_DONE) rtm_dpi_engine_reset();
        recent.delete();
        env.apb.write(RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
      end

      EventReset: begin
        bit [31:0] data;
        bit slverr;
        env.submit(job);
        wait_some(100, timeout / 6 + 200);
        phase($sformatf("reset of the block and the memory at cycle %0d", env.sb.now));
        monitor_on = 0;
        env.apb.lock.get(1);
        env.reset_block($urandom_range(1, 8), 1);
        env.apb.setup(1'b0, RTM_REG_STATUS, 0, 4'h0);
        @(posedge env.sys.clk);
        env.apb.finish(data, slverr);
        env.apb.lock.put(1);
        rtm_report::check(!slverr && data == (32'd1 << RTM_STATUS_DRAINED),
                          $sformatf("STATUS in the first cycle after reset: 0x%08h, PSLVERR %0b", data, slverr));
        env.apb.read_check(RTM_REG_CQ_TAG, 0, "no record after reset");
        env.apb.read_check(RTM_REG_STICKY, 0, "STICKY after reset");
        env.apb.write(RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);
        recent.delete();
        monitor_on = 1;
      end

      EventAxiError: begin
        int channel = $urandom_range(0, int'(env.mem.last_write_channel()));
        bit [1:0] resp = $urandom_range(0, 1) ? 2'b10 : 2'b11;
        int unsigned skip = $urandom_range(0, 4);
        env.mem.arm_error(channel, skip, resp);
        phase($sformatf("error response %0d on channel %0d after %0d of its bursts", resp, channel, skip));
        env.submit(job);
        collect(job, timeout, outcome);
        env.mem.disarm_error();
        if (env.mem.err_fired) begin
          int code = channel <= RTM_CH_RD5 ? RTM_ERR_AXI_READ : RTM_ERR_AXI_WRITE;
          rtm_report::check(outcome == RTM_OUT_ERROR,
                            $sformatf("%s: error outcome after the error response (outcome %0d)", job.describe(), outcome));
          if (outcome == RTM_OUT_ERROR)
            rtm_report::check_eq(rtm_scoreboard::err_code_of(env.sb.last_record), code, {job.describe(), " error code"});
          wait_idle(timeout, "after the error");
          clear_error(code, channel, resp, env.mem.err_fired_addr, job.describe());
          env.apb.write(RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
        end else begin
          phase($sformatf("channel %0d carried no armed burst in this job", channel));
          rtm_report::check(outcome == RTM_OUT_DONE, $sformatf("%s: done without an error response", job.describe()));
        end
        note_done(job, outcome);
      end

      EventFill: fill_queue(job);

      EventStray: begin
        env.submit(job);
        wait_some(50, timeout / 8 + 100);
        inject_stray();
        collect(job, timeout, outcome);
        finish_job(job, expected, outcome);
      end

      default: begin
        env.submit(job);
        collect(job, timeout, outcome);
        finish_job(job, expected, outcome);
      end
    endcase
    jobs_run++;
  endtask

  task finish_job(rtm_job job, int expected, int outcome);
    if (expected != RTM_ERR_NONE) begin
      rtm_report::check(outcome == RTM_OUT_ERROR, $sformatf("%s: error outcome", job.describe()));
      wait_idle(2000, "after the descriptor error");
      clear_error(expected, 0, 0, 0, job.describe());
      env.apb.write(RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    end else begin
      rtm_report::check(outcome == RTM_OUT_DONE, $sformatf("%s: done (outcome %0d)", job.describe(), outcome));
    end
    note_done(job, outcome);
  endtask

  task wait_drained(int unsigned timeout, string what);
    bit [31:0] status;
    longint deadline = env.sb.now + timeout;
    do begin
      env.read_status(status);
      if (status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY] && !status[RTM_STATUS_ABORTING]) break;
    end while (env.sb.now < deadline);
    rtm_report::check(status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY] && !status[RTM_STATUS_ABORTING],
                      $sformatf("%s: drained and idle (STATUS 0x%08h)", what, status));
    rtm_report::check(env.mem.outstanding() == 0,
                      $sformatf("%s: nothing outstanding at the memory (%0d)", what, env.mem.outstanding()));
  endtask

  // A stray R beat or B response on an idle ID, then the sticky bit
  task inject_stray();
    int id = -1;
    bit read = $urandom_range(0, 1);
    int unsigned sent = env.mem.stray_sent;
    longint deadline;
    for (int tries = 0; tries < 16 && id < 0; tries++) begin
      int candidate = $urandom_range(0, 15);
      if (read ? env.mem.read_idle(candidate) : env.mem.write_idle(candidate)) id = candidate;
    end
    if (id < 0) begin
      phase("no idle ID for a stray response");
      return;
    end
    phase($sformatf("stray %s response on ID %0d at cycle %0d", read ? "R" : "B", id, env.sb.now));
    if (read) env.mem.inject_stray_r(id);
    else env.mem.inject_stray_b(id);
    deadline = env.sb.now + 5000;
    while (env.mem.stray_sent == sent && env.sb.now < deadline) env.wait_cycles(1);
    rtm_report::check(env.mem.stray_sent != sent, "stray response sent");
    env.wait_cycles(4);
    env.apb.read_check(RTM_REG_STICKY, 32'd1 << RTM_STICKY_STRAY, "STICKY.STRAY after a stray", 32'd1 << RTM_STICKY_STRAY);
    env.apb.read_check(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_STRAY, "IRQ_RAW.STRAY after a stray", 32'd1 << RTM_IRQ_STRAY);
    env.apb.write(RTM_REG_STICKY, 32'd1 << RTM_STICKY_STRAY);
    env.apb.write(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_STRAY);
    env.apb.read_check(RTM_REG_STICKY, 0, "STICKY.STRAY cleared", 32'd1 << RTM_STICKY_STRAY);
  endtask

  // Halt on an invalid descriptor, fill the queue, overflow it, then run the queue
  task fill_queue(rtm_job_random bad);
    rtm_job_random queued[$];
    rtm_job_random extra;
    bit [31:0] status;
    int outcome;

    env.submit(bad);
    collect(bad, 20_000, outcome);
    rtm_report::check(outcome == RTM_OUT_ERROR, $sformatf("%s: error outcome", bad.describe()));
    note_done(bad, outcome);

    for (int i = 0; i < RTM_DQ_DEPTH; i++) begin
      rtm_job_random job = draw_job($sformatf("queued %0d", i), fill_size, 0);
      phase($sformatf("queue tag 0x%0h: %s", job.tag, job.settings()));
      env.submit(job);
      queued.push_back(job);
    end
    env.read_status(status);
    rtm_report::check_eq(status[RTM_STATUS_DQ_COUNT_LSB+:4], RTM_DQ_DEPTH, "descriptor queue full while halted");
    env.sb.cov.sample_queue(int'(status[RTM_STATUS_DQ_COUNT_LSB+:4]), 0);

    phase("push to the full queue");
    extra = draw_job("overflow", fill_size, 0);
    extra.write_registers(env.apb);
    env.push(extra, 1'b1);
    env.read_status(status);
    rtm_report::check_eq(status[RTM_STATUS_DQ_COUNT_LSB+:4], RTM_DQ_DEPTH, "queue unchanged by the refused push");
    env.apb.read_check(RTM_REG_STICKY, 32'd1 << RTM_STICKY_OVERFLOW, "STICKY.OVERFLOW", 32'd1 << RTM_STICKY_OVERFLOW);
    env.apb.read_check(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_OVERFLOW, "IRQ_RAW.OVERFLOW", 32'd1 << RTM_IRQ_OVERFLOW);
    env.sb.cov.sample_queue(int'(status[RTM_STATUS_DQ_COUNT_LSB+:4]), 1);
    env.apb.write(RTM_REG_STICKY, 32'd1 << RTM_STICKY_OVERFLOW);
    env.apb.write(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_OVERFLOW);
    env.apb.read_check(RTM_REG_STICKY, 0, "STICKY.OVERFLOW cleared", 32'd1 << RTM_STICKY_OVERFLOW);

    clear_error(bad.expected_error(), 0, 0, 0, bad.describe());
    foreach (queued[i]) begin
      collect(queued[i], timeout_of(queued[i]), outcome);
      rtm_report::check(outcome == RTM_OUT_DONE, $sformatf("%s: done (outcome %0d)", queued[i].describe(), outcome));
      note_done(queued[i], outcome);
    end
    env.apb.write(RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
  endtask

  virtual task run();
    event_e what;
    void'($urandom(seed));
    phase($sformatf("seed %0d, build STAGES %0d LINE_W %0d POST_EN %0d TRI_EN %0d SPAD_EN %0d, up to %0d jobs",
                    seed, env.stages, env.line_w, env.post_en, env.tri_en, env.spad_en, job_count));
    draw_memory();
    env.apb.write(RTM_REG_IRQ_EN, (32'd1 << RTM_IRQ_W) - 1);
    monitor_on = 1;
    fork
      monitor();
    join_none

    while (jobs_run < job_count && env.sb.now < cycle_limit) begin
      what = EventNone;
      if ($urandom_range(0, 99) < event_pct) what = event_e'($urandom_range(EventAbort, EventStray));
      run_one(what);
    end

    // Add lift jobs until one clamps, because the random mix can miss it
    for (int extra = 0; extra < 4 && largest_size >= 6 && env.sb.clamped_jobs == 0; extra++) begin
      phase("no job clamped samples yet, adding a lift job");
      next_motion = "lift";
      run_one(EventNone);
    end
    next_motion = "";
    monitor_on = 0;

    phase($sformatf("seed %0d: %0d jobs, events abort %0d reset %0d axi_error %0d fill %0d stray %0d, %0d status reads while running",
                    seed, jobs_run, events_run[EventAbort], events_run[EventReset], events_run[EventAxiError],
                    events_run[EventFill], events_run[EventStray], monitor_reads));
    phase($sformatf("deadline checks on %0d jobs with a budget, %0d ended by the deadline; %0d jobs clamped samples (%0d in all)",
                    env.sb.budget_jobs, env.sb.deadline_jobs, env.sb.clamped_jobs, env.sb.clamped_total));
    phase($sformatf("deadline rule applied at %0d checks, %0d of them within the margin on %0d jobs",
                    env.sb.rule_checks, env.sb.rule_either, env.sb.rule_either_jobs));

    // The lift motion on the taller pictures carries warp samples past the cache window
    if (largest_size >= 6)
      rtm_report::check(env.sb.clamped_jobs > 0,
                        $sformatf("clamped count compared with a nonzero model value (%0d jobs)",
                                  env.sb.clamped_jobs));
    wait_idle(50_000, "end of the run");
  endtask
endclass
