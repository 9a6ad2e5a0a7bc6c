// Boundary cycles of a preemption

class rtm_test_ctx_bsw extends rtm_test_ctx_base;
  // B_sw of the start latency bound (Microarchitecture, section Scheduler)
  localparam int BoundaryCycles = 64;

  // Cycles a low job may show no request after a batch before the next push goes anyway
  localparam int ResumeTimeout = 20000;

  // Cycles a held push waits for SOLVE0 at level 2
  localparam int HoldTimeout = 200000;

  typedef enum int {
    BswCommand,
    BswTake,
    BswRecord,
    BswRead,
    BswWrite,
    BswResponse,
    BswReadLast,
    BswLaunch,
    BswEnd
  } bsw_event_e;

  // Kinds of a launch, in the value of its event
  localparam int LaunchCopy = 1;
  localparam int LaunchDatapath = 2;

  // A request is logged at the first cycle of its VALID, the rest at their handshake
  typedef struct {
    longint     cycle;
    bsw_event_e kind;
    int         ctx;
    int         value;
    int         segment;
    bit [31:0]  tag;
  } bsw_event_t;

  typedef struct {
    longint cycles;
    string  where;
  } step_t;

  // Areas of a request
  localparam int AnyArea = 0;
  localparam int OutsideImage = 1;
  localparam int InsideImage = 2;

  bsw_event_t port_log[$];
  bit         port_watching = 0;

  // Launches seen on the taps between sequencer and DMA
  int         datapath_launches = 0;
  int         copy_launches = 0;
  int         launch_problems = 0;
  string      first_launch_problem = "";
  longint     start_offset_least = 0;
  longint     start_offset_most = 0;

  // Latest take, record and request of each context, for the pushing thread
  longint     take_cycle[2] = '{-1, -1};
  bit [31:0]  take_tag[2];
  longint     record_cycle[2] = '{-1, -1};
  bit [31:0]  record_tag[2];
  longint     request_cycle[2] = '{-1, -1};

  // First read of each pyramid level of the low job, per context
  longint     pyramid_read[2][1:4];

  // Samples of the four steps that B_sw covers
  step_t      ready_steps[$];
  step_t      restore_steps[$];
  step_t      spill_steps[$];
  step_t      take_steps[$];

  // The same steps timed from AXI handshakes alone, upper bounds
  step_t      restore_port_steps[$];
  step_t      spill_port_steps[$];

  // Cycles from the last B of a pass to the end of the pass on the busy bits
  longint     end_lag_least = -1;
  longint     end_lag_most = -1;

  // Steps (b), (c) and (d) seen in the same preemption, which the wait of one high job crosses
  step_t      chains[$];

  // Waits of the high context against W_h, over every phase
  int         waits_checked = 0;
  longint     least_room = -1;
  string      least_room_where = "";

  bit         pressing = 0;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "ctx_bsw";
  endfunction

  function void say(string what);
    rtm_report::note($sformatf("%s: %s", name, what));
  endfunction

  // Port log

  function void add_event(longint at, bsw_event_e kind, int ctx, int value, int seg,
                          bit [31:0] tag);
    port_log.push_back('{at, kind, ctx, value, seg, tag});
  endfunction

  function void launch_problem(string what);
    launch_problems++;
    if (first_launch_problem == "") first_launch_problem = what;
  endfunction

  // Launch and end of every pass on the taps. A pass is launched in the first
  // cycle of its first channel command or of its pass_start pulse (section
  // Pass configuration and section DMA programming of the Microarchitecture
  // chapter), and it ends when no channel is busy (section DMA programming).
  // Its end is logged at the last cycle in which a channel was busy. A pass
  // without pass_start is a copy, which starts no datapath unit (section Copy
  // path).
  task watch_launches();
    bit     in_pass = 0;
    bit     was_busy = 0;
    bit     copy_flag = 0;
    int     launch_index = -1;
    int     starts = 0;
    longint first_command = -1;
    longint first_start = -1;
    longint launched = -1;
    forever begin
      longint now;
      @(posedge env.sys.clk);
      now = cycle();
      if (env.sys.rst_n !== 1'b1) begin
        in_pass = 0;
        continue;
      end

      // Open a pass at its first command or start pulse
      if (!in_pass && (env.sys.ch_cmd_valid === 1'b1 || env.sys.pass_start === 1'b1)) begin
        in_pass = 1;
        was_busy = 0;
        starts = 0;
        first_command = -1;
        first_start = -1;
        launched = now;
        copy_flag = 0;
        add_event(now, BswLaunch, int'(env.sys.run_ctx), LaunchCopy, -1, 0);
        launch_index = port_log.size() - 1;
      end
      if (!in_pass) continue;

      // Follow the pass until no channel is busy
      if (env.sys.ch_cmd_valid === 1'b1 && first_command < 0) begin
        first_command = now;
        copy_flag = env.sys.dma_copy === 1'b1;
      end
      if (env.sys.pass_start === 1'b1) begin
        if (starts == 0) first_start = now;
        starts++;
        if (launch_index >= 0 && launch_index < port_log.size() && port_log[launch_index].cycle == launched)
          port_log[launch_index].value = LaunchDatapath;
      end
      if (env.sys.ch_busy !== '0) begin
        was_busy = 1;
        continue;
      end
      if (!was_busy) continue;
      add_event(now - 1, BswEnd, int'(env.sys.run_ctx), starts, -1, 0);
      in_pass = 0;

      // Check the pass against the chapter: one start pulse, or a copy flag at the first command
      if (starts > 1)
        launch_problem($sformatf("%0d pass_start pulses in the pass launched at cycle %0d", starts, launched));
      if (starts == 0) begin
        copy_launches++;
        if (!copy_flag)
          launch_problem($sformatf("pass launched at cycle %0d has no pass_start and dma_copy low at its first command",
                                   launched));
      end else begin
        datapath_launches++;
      end
      if (starts == 1 && first_command >= 0) begin
        longint offset = first_start - first_command;
        if (datapath_launches == 1 || offset < start_offset_least) start_offset_least = offset;
        if (datapath_launches == 1 || offset > start_offset_most) start_offset_most = offset;
      end
    end
  endtask

  task watch_port();
    longint ar_since = -1;
    longint aw_since = -1;
    fork
      watch_launches();
    join_none
    forever begin
      longint now;
      @(posedge env.sys.clk);
      now = cycle();
      if (env.sys.rst_n !== 1'b1) begin
        ar_since = -1;
        aw_since = -1;
        continue;
      end

      // Register commands that took effect
      if (env.apb_vif.psel === 1'b1 && env.apb_vif.penable === 1'b1 &&
          env.apb_vif.pready === 1'b1 && env.apb_vif.pwrite === 1'b1 &&
          env.apb_vif.pslverr !== 1'b1 && env.apb_vif.pstrb[0] === 1'b1 &&
          (env.apb_vif.paddr & ~RTM_PAGE_STRIDE) == RTM_REG_CMD)
        add_event(now, BswCommand, int'(env.apb_vif.paddr[9]), int'(env.apb_vif.pwdata[3:0]), -1, 0);

      // Takes and records on the queue taps
      for (int c = 0; c < 2; c++) begin
        if (env.sys.desc_fire[c] === 1'b1) begin
          take_cycle[c] = now;
          take_tag[c] = env.sys.desc_data[c*RTM_DESC_W+RTM_DESC_TAG_LSB+:32];
          add_event(now, BswTake, c, 0, -1, take_tag[c]);
        end
        if (env.sys.cmpl_fire[c] === 1'b1) begin
          record_cycle[c] = now;
          record_tag[c] = env.sys.cmpl_data[c*RTM_CMPL_W+RTM_CMPL_TAG_LSB+:32];
          add_event(now, BswRecord, c, 0, -1, record_tag[c]);
        end
      end

      // Requests from the first cycle of VALID
      if (env.axi_vif.arvalid === 1'b1) begin
        if (ar_since < 0) ar_since = now;
        if (env.axi_vif.arready === 1'b1) begin
          int c = int'(env.axi_vif.arid[RTM_AXI_ID_CTX_BIT]);
          add_event(ar_since, BswRead, c, int'(env.axi_vif.arlen) + 1,
                    segment(c, 0, int'(env.axi_vif.arid[3:0]), env.axi_vif.araddr), 0);
          note_pyramid_read(c, env.axi_vif.araddr, now);
          request_cycle[c] = now;
          ar_since = -1;
        end
      end else begin
        ar_since = -1;
      end
      if (env.axi_vif.awvalid === 1'b1) begin
        if (aw_since < 0) aw_since = now;
        if (env.axi_vif.awready === 1'b1) begin
          int c = int'(env.axi_vif.awid[RTM_AXI_ID_CTX_BIT]);
          add_event(aw_since, BswWrite, c, int'(env.axi_vif.awlen) + 1,
                    segment(c, 1, int'(env.axi_vif.awid[3:0]), env.axi_vif.awaddr), 0);
          request_cycle[c] = now;
          aw_since = -1;
        end
      end else begin
        aw_since = -1;
      end

      // Write responses and last read beats
      if (env.axi_vif.bvalid === 1'b1 && env.axi_vif.bready === 1'b1)
        add_event(now, BswResponse, int'(env.axi_vif.bid[RTM_AXI_ID_CTX_BIT]), 0, -1, 0);
      if (env.axi_vif.rvalid === 1'b1 && env.axi_vif.rready === 1'b1 && env.axi_vif.rlast === 1'b1)
        add_event(now, BswReadLast, int'(env.axi_vif.rid[RTM_AXI_ID_CTX_BIT]), 0, -1, 0);
    end
  endtask

  function void note_pyramid_read(int ctx, bit [31:0] addr, longint now);
    rtm_job job = image_job[ctx];
    if (job == null) return;
    for (int l = 1; l < job.levels && l <= 4; l++)
      if (addr >= pyramid_low(job, l) && addr < pyramid_high(job, l) && pyramid_read[ctx][l] < 0)
        pyramid_read[ctx][l] = now;
  endfunction

  function void start_port_log();
    port_log.delete();
    if (port_watching) return;
    port_watching = 1;
    fork
      watch_port();
    join_none
  endfunction

  static function bit in_area(bsw_event_t e, int area);
    if (area == OutsideImage) return e.segment < 0;
    if (area == InsideImage) return e.segment >= 0;
    return 1;
  endfunction

  // First and last event of a kind and context in [from, stop), -1 if none
  function longint first_event(bsw_event_e kind, int ctx, longint from, longint stop,
                               int area, output int value);
    longint found = -1;
    value = 0;
    foreach (port_log[i]) begin
      bsw_event_t e = port_log[i];
      if (e.kind != kind || e.ctx != ctx || e.cycle < from || e.cycle >= stop) continue;
      if (!in_area(e, area)) continue;
      if (found < 0 || e.cycle < found) begin
        found = e.cycle;
        value = e.value;
      end
    end
    return found;
  endfunction

  function longint last_event(bsw_event_e kind, int ctx, longint from, longint stop);
    longint found = -1;
    foreach (port_log[i]) begin
      bsw_event_t e = port_log[i];
      if (e.kind == kind && e.ctx == ctx && e.cycle >= from && e.cycle < stop && e.cycle > found)
        found = e.cycle;
    end
    return found;
  endfunction

  // First AR or AW of a context in [from, stop), and whether it is a write
  function longint first_request(int ctx, longint from, longint stop, int area,
                                 output bit write, output int beats);
    int read_beats, write_beats;
    longint read_at = first_event(BswRead, ctx, from, stop, area, read_beats);
    longint write_at = first_event(BswWrite, ctx, from, stop, area, write_beats);
    write = write_at >= 0 && (read_at < 0 || write_at < read_at);
    beats = write ? write_beats : read_beats;
    return write ? write_at : read_at;
  endfunction

  function longint tag_event(bsw_event_e kind, int ctx, bit [31:0] tag);
    foreach (port_log[i])
      if (port_log[i].kind == kind && port_log[i].ctx == ctx && port_log[i].tag == tag)
        return port_log[i].cycle;
    return -1;
  endfunction

  static function longint largest(step_t steps[$], output string where);
    longint most = -1;
    where = "no sample";
    foreach (steps[i])
      if (steps[i].cycles > most) begin
        most = steps[i].cycles;
        where = steps[i].where;
      end
    return most;
  endfunction

  // Start latency bound

  // W_h of a low job: the copies before and after each pass of the model
  // list, its nominal length, and B_sw
  function longint start_bound(rtm_job job, output string worst);
    rtm_plan plan = new(env.stages, job, env.chain_w);
    longint most = 0;
    worst = "none";
    plan.set_spad(env.spad_en, env.spad_kib);
    env.sbs[0].select_model();
    if (!plan.from_model(0)) rtm_report::fail($sformatf("%s: model pass list", job.describe()));
    env.sbs[0].release_model();
    foreach (plan.passes[i]) begin
      rtm_pass_t pass = plan.passes[i];
      longint copy_in = i == 0 ? 0 :
          rtm_plan::copy_nominal(plan.image_beats_after(plan.passes[i-1].kind,
                                                        plan.passes[i-1].level));
      longint copy_out = rtm_plan::copy_nominal(plan.image_beats_after(pass.kind, pass.level));
      longint term = copy_in + pass.nominal + copy_out;
      if (term > most) begin
        most = term;
        worst = $sformatf("%s%0d: %0d + %0d + %0d", rtm_plan::kind_name(pass.kind), pass.level,
                          copy_in, pass.nominal, copy_out);
      end
    end
    return most + BoundaryCycles;
  endfunction

  // Register commands that make a context ready

  // Time a command of a context to the take of the job it lets in
  task time_command(int ctx, int command, rtm_job job, longint from, string what);
    longint deadline = cycle() + 20000;
    longint issued = -1;
    longint taken;
    while (tag_event(BswTake, ctx, job.tag) < 0 && cycle() < deadline) env.wait_cycles(1);
    taken = tag_event(BswTake, ctx, job.tag);
    foreach (port_log[i]) begin
      bsw_event_t e = port_log[i];
      if (e.kind == BswCommand && e.ctx == ctx && e.value[command] && e.cycle >= from &&
          (taken < 0 || e.cycle <= taken))
        issued = e.cycle;
    end
    rtm_report::check(taken >= 0 && issued >= 0 && taken > issued,
                      $sformatf("%s: command at cycle %0d, take of %s at %0d", what, issued,
                                job.describe(), taken));
    if (taken < 0 || issued < 0) return;
    ready_steps.push_back('{taken - issued, what});
    say($sformatf("%s: take %0d cycles after the command", what, taken - issued));
  endtask

  // A push to an idle engine, after a random pause
  task idle_pushes(int ctx);
    rtm_job model = quick_job($sformatf("context %0d, pushed while idle", ctx));
    program_on(ctx, model);
    for (int i = 1; i <= 3; i++) begin
      rtm_job job = retag(model, $sformatf("%s %0d", model.name, i));
      longint from;
      env.wait_cycles($urandom_range(1, 40));
      from = cycle();
      repush_on(ctx, job);
      time_command(ctx, RTM_CMD_PUSH, job, from, $sformatf("push %0d of context %0d while idle", i, ctx));
      expect_on(ctx, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    end
  endtask

  // A pop that gives a full completion queue room again
  task pop_ready(int ctx);
    rtm_job model = quick_job($sformatf("context %0d, completion queue filler", ctx));
    rtm_job fillers[$];
    rtm_job blocked;
    bit [RTM_CMPL_W-1:0] record;
    bit [31:0] status;
    longint from;

    program_on(ctx, model);
    for (int i = 0; i < RTM_CQ_DEPTH; i++) begin
      fillers.push_back(retag(model, $sformatf("%s %0d", model.name, i)));
      repush_on(ctx, fillers[i]);
    end
    env.wait_records(RTM_CQ_DEPTH, 200000, $sformatf("context %0d completion queue full", ctx), ctx);
    blocked = retag(model, $sformatf("context %0d, behind a full completion queue", ctx));
    repush_on(ctx, blocked);
    env.wait_cycles(300);
    status_on(ctx, status);
    rtm_report::check(tag_event(BswTake, ctx, blocked.tag) < 0 &&
                      status[RTM_STATUS_DQ_COUNT_LSB+:4] == 1,
                      $sformatf("context %0d holds its job while the completion queue is full (STATUS 0x%08h)",
                                ctx, status));
    from = cycle();
    pop_on(ctx, record);
    rtm_report::check_eq(record[RTM_CMPL_TAG_LSB+:32], fillers[0].tag,
                         $sformatf("context %0d first record popped", ctx));
    time_command(ctx, RTM_CMD_POP, blocked, from, $sformatf("pop of context %0d with a job queued", ctx));
    for (int i = 1; i < RTM_CQ_DEPTH; i++)
      expect_on(ctx, fillers[i], RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    expect_on(ctx, blocked, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
  endtask

  // An error clear that lets a halted context run its queued job
  task error_clear_ready(int ctx);
    rtm_job model = quick_job($sformatf("context %0d, SLVERR on RD0", ctx));
    rtm_job queued;
    bit [31:0] status;
    longint from;
    longint deadline;

    program_on(ctx, model);
    env.mem.arm_error((ctx << RTM_AXI_ID_CTX_BIT) | RTM_CH_RD0, 0, 2'b10);
    push_on(ctx, model);
    expect_on(ctx, model, RTM_OUT_ERROR, RTM_ERR_AXI_READ, job_timeout);
    rtm_report::check(env.mem.err_fired, $sformatf("SLVERR given on RD0 of context %0d", ctx));
    deadline = cycle() + 20000;
    do status_on(ctx, status);
    while (!(status[RTM_STATUS_HALTED] && status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY]) &&
           cycle() < deadline);

    queued = retag(model, $sformatf("context %0d, queued while halted", ctx));
    repush_on(ctx, queued);
    env.wait_cycles(300);
    status_on(ctx, status);
    rtm_report::check(tag_event(BswTake, ctx, queued.tag) < 0 && status[RTM_STATUS_HALTED] &&
                      status[RTM_STATUS_DQ_COUNT_LSB+:4] == 1,
                      $sformatf("context %0d halted with its job queued (STATUS 0x%08h)", ctx, status));
    write_on(ctx, RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    from = cycle();
    write_on(ctx, RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
    time_command(ctx, RTM_CMD_ERR_CLEAR, queued, from,
                 $sformatf("error clear of context %0d with a job queued", ctx));
    expect_on(ctx, queued, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
  endtask

  // Preemptions at every boundary of a low job

  // Once the low job has launched SOLVE0 at level 3, hold the next push
  // until it launches SOLVE0 at level 2. A preemption at the end of level 3
  // would save F(3) for the whole of level 2, and then no SPILL at level 2
  // follows a pass that is seen at the port.
  task hold_over_level3(int low, rtm_job job);
    longint deadline = cycle() + HoldTimeout;
    if (pyramid_read[low][3] < 0 || pyramid_read[low][2] >= 0) return;
    say($sformatf("holding the next push of context %0d until SOLVE0 at level 2", 1 - low));
    while (pyramid_read[low][2] < 0 && !(record_tag[low] == job.tag && record_cycle[low] >= 0) &&
           cycle() < deadline)
      env.wait_cycles(1);
    rtm_report::check(pyramid_read[low][2] >= 0,
                      $sformatf("%s: SOLVE0 at level 2 seen within %0d cycles of the hold",
                                job.describe(), HoldTimeout));
  endtask

  // Push a high job during the low job's PYR, and each later one as soon as
  // the low job is back, so that its wait starts at the RESTORE
  task press(int low, rtm_job job, rtm_job model, bit hold);
    int high = 1 - low;
    int count = 0;
    longint deadline;
    pressing = 1;
    deadline = cycle() + 20000;
    while (!(take_tag[low] == job.tag && take_cycle[low] >= 0) && cycle() < deadline)
      env.wait_cycles(1);
    env.wait_cycles(200);
    while (!(record_tag[low] == job.tag && record_cycle[low] >= 0)) begin
      rtm_job next = retag(model, $sformatf("%s %0d", model.name, count + 1));
      longint back;
      if (hold && count > 0) hold_over_level3(low, job);
      if (record_tag[low] == job.tag && record_cycle[low] >= 0) break;
      count++;
      repush_on(high, next);
      while (!(record_tag[high] == next.tag && record_cycle[high] >= 0) &&
             !(record_tag[low] == job.tag && record_cycle[low] >= 0))
        env.wait_cycles(1);
      if (record_tag[low] == job.tag && record_cycle[low] >= 0) break;
      back = record_cycle[high];
      deadline = cycle() + ResumeTimeout;
      while (request_cycle[low] <= back && !(record_tag[low] == job.tag && record_cycle[low] >= 0) &&
             cycle() < deadline)
        env.wait_cycles(1);
    end
    say($sformatf("%0d high jobs pushed on context %0d during %s", count, high, job.describe()));
    pressing = 0;
  endtask

  // Launches of a context in [from, stop) and their kinds, in order
  function void launches_of(int ctx, longint from, longint stop, ref longint at[$], ref int kinds[$]);
    at.delete();
    kinds.delete();
    foreach (port_log[i]) begin
      bsw_event_t e = port_log[i];
      if (e.kind == BswLaunch && e.ctx == ctx && e.cycle >= from && e.cycle < stop) begin
        at.push_back(e.cycle);
        kinds.push_back(e.value);
      end
    end
  endfunction

  function void note_end_lag(longint lag);
    if (end_lag_least < 0 || lag < end_lag_least) end_lag_least = lag;
    if (lag > end_lag_most) end_lag_most = lag;
  endfunction

  // Split the low job's time around every preemption and time each step from
  // the last write of a pass and from the end of a copy to the tapped launch
  function void measure_job(int low, rtm_job job, string label, bit hold);
    int high = 1 - low;
    longint start = tag_event(BswTake, low, job.tag);
    longint finish = tag_event(BswRecord, low, job.tag);
    rtm_plan plan = env.sbs[low].last_plan;
    rtm_scoreboard::spill_t spills[$];
    longint takes[$];
    longint all_at[$];
    int all_kinds[$];
    int datapath = 0;
    longint resume = start;
    longint restore_cycles = -1;
    string  restore_where = "";
    int port_spills = 0;
    int timed_spills = 0;
    int timed_restores = 0;
    int direct_takes = 0;

    if (start < 0 || finish < 0 || plan == null || plan.job.tag != job.tag) begin
      rtm_report::fail($sformatf("%s: take at %0d, record at %0d and pass list of %s not all seen",
                                 label, start, finish, job.describe()));
      return;
    end
    foreach (env.sbs[low].last_spills[k])
      if (!env.sbs[low].last_spills[k].kept) spills.push_back(env.sbs[low].last_spills[k]);
    foreach (port_log[i])
      if (port_log[i].kind == BswTake && port_log[i].ctx == high && port_log[i].cycle > start &&
          port_log[i].cycle < finish)
        takes.push_back(port_log[i].cycle);
    rtm_report::check(takes.size() == spills.size() && takes.size() > 0,
                      $sformatf("%s: %0d takes of context %0d during the low job, %0d preemptions matched by the model",
                                label, takes.size(), high, spills.size()));
    if (takes.size() != spills.size()) return;

    // Check that the taps see every pass of the model's list launched once
    launches_of(low, start, finish + 1, all_at, all_kinds);
    foreach (all_kinds[i]) if (all_kinds[i] == LaunchDatapath) datapath++;
    rtm_report::check(datapath == plan.passes.size(),
                      $sformatf("%s: %0d datapath passes launched by context %0d, %0d in the model's list, and %0d copies",
                                label, datapath, low, plan.passes.size(), all_kinds.size() - datapath));

    foreach (takes[k]) begin
      rtm_scoreboard::spill_t spill = spills[k];
      longint take = takes[k];
      longint limit = k + 1 < takes.size() ? takes[k+1] : finish + 1;
      rtm_pass_t ended, next;
      longint at[$];
      int kinds[$];
      int pass_at;
      bit end_seen, start_seen, write;
      longint spill_launch = -1;
      longint pass_launch, pass_end, pass_last_b, pass_done, spill_first, spill_end, spill_last_b;
      longint high_first, back, batch_end, restore_end, pass_first, restore_last_r;
      int beats, value;
      string boundary, text, done_from;
      longint spill_cycles = -1;
      longint take_cycles = -1;

      if (spill.boundary < 0 || spill.boundary + 1 >= plan.passes.size()) begin
        rtm_report::fail($sformatf("%s: preemption %0d matches no boundary of the pass list %s",
                                   label, k + 1, plan.describe()));
        continue;
      end
      ended = plan.passes[spill.boundary];
      next = plan.passes[spill.boundary + 1];
      boundary = $sformatf("%s, preemption %0d after %s%0d, %0d image bytes", label, k + 1,
                           rtm_plan::kind_name(ended.kind), ended.level, spill.bytes);

      // A pass ends at the port when every write goes over AXI, and starts there when it has traffic
      end_seen = ended.wr_beats > 0 && ended.spad_beats == 0;
      start_seen = next.rd_beats > 0 || next.wr_beats > 0;
      text = boundary;

      // Find the last low pass before the take, and the SPILL after it
      launches_of(low, resume, take, at, kinds);
      if (at.size() > 0 && kinds[at.size()-1] == LaunchCopy) spill_launch = at[at.size()-1];
      pass_at = at.size() - (spill_launch >= 0 ? 2 : 1);
      if (pass_at < 0 || kinds[pass_at] != LaunchDatapath) begin
        rtm_report::fail($sformatf("%s: no launch of a low pass before the take at %0d (%0d launches)",
                                   boundary, take, at.size()));
        continue;
      end
      pass_launch = at[pass_at];
      pass_end = first_event(BswEnd, low, pass_launch, take, AnyArea, value);
      pass_last_b = last_event(BswResponse, low, pass_launch, spill_launch >= 0 ? spill_launch : take);
      if (pass_end < 0) begin
        rtm_report::fail($sformatf("%s: no end of the low pass launched at %0d", boundary, pass_launch));
        continue;
      end

      // Take the last B of a pass whose writes all go over AXI, else its end on the busy bits
      if (end_seen && pass_last_b >= 0) begin
        pass_done = pass_last_b;
        done_from = "last B";
        note_end_lag(pass_end - pass_last_b);
      end else begin
        pass_done = pass_end;
        done_from = "pass end";
      end

      // The SPILL seen at the port and on the taps
      spill_first = first_event(BswWrite, low, resume, take, InsideImage, beats);
      rtm_report::check((spill_first >= 0) == (spill_launch >= 0),
                        $sformatf("%s: SPILL write at the port at %0d and copy launched before the take at %0d agree",
                                  boundary, spill_first, spill_launch));

      // Low pass to SPILL and SPILL to take, or low pass to take
      if (spill_launch >= 0) begin
        rtm_report::check(spill.bytes > 0,
                          $sformatf("%s: a SPILL ran where the model copies nothing out", boundary));
        spill_cycles = spill_launch - pass_done;
        spill_steps.push_back('{spill_cycles, $sformatf("%s, from the %s of the pass", boundary, done_from)});
        timed_spills++;
        text = {text, $sformatf(": %s to SPILL launch %0d", done_from, spill_cycles)};
        if (done_from == "last B") port_spills++;
        if (done_from == "last B" && spill_first >= 0) begin
          longint raw = spill_first - pass_last_b;
          longint startup = RTM_SPAD_RD_LAT + beats - 1;
          spill_port_steps.push_back('{raw - startup, $sformatf("%s (first AW %0d cycles after the last B, %0d of them the start-up of a %0d-beat burst)",
                                                            boundary, raw, startup, beats)});
          text = {text, $sformatf(" (last B to first AW %0d)", raw)};
        end
        spill_end = first_event(BswEnd, low, spill_launch, take, AnyArea, value);
        spill_last_b = last_event(BswResponse, low, spill_launch, take);
        if (spill_last_b >= 0 && spill_end >= spill_last_b) begin
          note_end_lag(spill_end - spill_last_b);
          take_cycles = take - spill_last_b;
          take_steps.push_back('{take_cycles, {boundary, ", after its SPILL"}});
          text = {text, $sformatf(", SPILL last B to take %0d", take_cycles)};
        end else begin
          rtm_report::fail($sformatf("%s: SPILL launched at %0d with its last B at %0d and its end at %0d",
                                     boundary, spill_launch, spill_last_b, spill_end));
        end
      end else begin
        take_cycles = take - pass_done;
        take_steps.push_back('{take_cycles, $sformatf("%s, no SPILL, from the %s of the pass", boundary, done_from)});
        direct_takes++;
        text = {text, $sformatf(": no SPILL, %s to take %0d", done_from, take_cycles)};
      end

      // The RESTORE timed at the last return, the pass after it and the switch now
      if (restore_cycles >= 0 && take_cycles >= 0)
        chains.push_back('{restore_cycles + (spill_cycles > 0 ? spill_cycles : 0) + take_cycles,
                           $sformatf("%s: (b) %0d at the %s, (c) %s, (d) %0d", boundary,
                                     restore_cycles, restore_where,
                                     spill_cycles >= 0 ? $sformatf("%0d", spill_cycles) : "none",
                                     take_cycles)});
      restore_cycles = -1;

      // Start-up of the high job and the return to the low job
      high_first = first_request(high, take, finish, AnyArea, write, beats);
      text = {text, $sformatf(", take to first high request %0d", high_first - take)};
      launches_of(low, take, limit, at, kinds);
      if (at.size() == 0) begin
        rtm_report::fail($sformatf("%s: no launch of the low job after the batch", boundary));
        say(text);
        continue;
      end
      back = at[0];
      batch_end = last_event(BswRecord, high, take, back);
      text = {text, $sformatf(", high record to low launch %0d", back - batch_end)};

      // RESTORE end to the launch of the next low pass
      if (kinds[0] == LaunchCopy) begin
        restore_end = first_event(BswEnd, low, back, limit, AnyArea, value);
        if (at.size() < 2 || kinds[1] != LaunchDatapath || restore_end < 0 || restore_end >= at[1]) begin
          rtm_report::fail($sformatf("%s: RESTORE launched at %0d, ended at %0d, with no low pass launched after it",
                                     boundary, back, restore_end));
        end else begin
          restore_cycles = at[1] - restore_end;
          restore_where = $sformatf("RESTORE before %s%0d", rtm_plan::kind_name(next.kind), next.level);
          restore_steps.push_back('{restore_cycles, $sformatf("%s, %s", boundary, restore_where)});
          timed_restores++;
          text = {text, $sformatf(", RESTORE end to %s%0d launch %0d", rtm_plan::kind_name(next.kind),
                                  next.level, restore_cycles)};
          pass_first = first_request(low, back, limit, OutsideImage, write, beats);
          restore_last_r = pass_first >= 0 ? last_event(BswReadLast, low, back, pass_first) : -1;
          if (start_seen && pass_first >= 0 && restore_last_r >= 0 &&
              first_event(BswWrite, low, back, pass_first, InsideImage, beats) < 0) begin
            restore_port_steps.push_back('{pass_first - restore_last_r, $sformatf("%s, %s", boundary, restore_where)});
            text = {text, $sformatf(" (last R to first request %0d)", pass_first - restore_last_r)};
          end
        end
      end else begin
        text = {text, ", no RESTORE"};
      end
      say(text);
      resume = back;
    end
    say($sformatf("%s: %0d preemptions, %0d SPILLs (%0d after a pass that ends at the port) and %0d RESTOREs timed, %0d takes straight after a low pass",
                  label, takes.size(), timed_spills, port_spills, timed_restores, direct_takes));
    if (hold)
      rtm_report::check(port_spills > 0,
                        $sformatf("%s: a SPILL timed from the last B of a low pass at the port", label));
  endfunction

  // Wait of every high job from the command that made it ready to its take
  // and to its first request, against W_h
  function void check_waits(int low, rtm_job job, longint from, string label);
    int high = 1 - low;
    string worst;
    longint bound = start_bound(job, worst);
    longint pushes[$];
    longint takes[$];
    longint longest = 0;
    foreach (port_log[i]) begin
      bsw_event_t e = port_log[i];
      if (e.cycle < from || e.ctx != high) continue;
      if (e.kind == BswCommand && e.value[RTM_CMD_PUSH]) pushes.push_back(e.cycle);
      if (e.kind == BswTake) takes.push_back(e.cycle);
    end
    pushes.sort();
    takes.sort();
    rtm_report::check(pushes.size() == takes.size() && pushes.size() > 0,
                      $sformatf("%s: %0d pushes and %0d takes of context %0d", label, pushes.size(),
                                takes.size(), high));
    say($sformatf("%s: W_h %0d, the largest term %s", label, bound, worst));
    foreach (pushes[i]) begin
      longint ready = pushes[i];
      longint first;
      longint waited, to_request;
      bit write;
      int beats;
      if (i >= takes.size()) break;
      if (i > 0) begin
        longint previous = last_event(BswRecord, high, from, takes[i]);
        if (previous > ready) ready = previous;
      end
      first = first_request(high, takes[i], takes[i] + 1_000_000, AnyArea, write, beats);
      waited = takes[i] - ready;
      to_request = first - ready;
      waits_checked++;
      if (longest < waited) longest = waited;
      if (least_room < 0 || bound - to_request < least_room) begin
        least_room = bound - to_request;
        least_room_where = $sformatf("%s, high job %0d", label, i + 1);
      end
      rtm_report::check(waited <= bound,
                        $sformatf("%s: high job %0d taken %0d cycles after it was ready, W_h %0d",
                                  label, i + 1, waited, bound));
      rtm_report::check(first >= 0 && to_request <= bound,
                        $sformatf("%s: high job %0d made its first request %0d cycles after it was ready, W_h %0d",
                                  label, i + 1, to_request, bound));
    end
    say($sformatf("%s: %0d high jobs, the longest wait to the take %0d cycles, W_h %0d", label,
                  takes.size(), longest, bound));
  endfunction

  // One low job preempted at every boundary it reaches, or with a hold over the end of level 3
  task run_low(int low, rtm_job job, string label, bit hold = 0);
    int high = 1 - low;
    rtm_job model = quick_job($sformatf("high, context %0d", high));
    rtm_ctx_batch batches[$];
    rtm_plan plan = new(env.stages, job, env.chain_w);
    longint from;

    job.budget = 32'(4 * plan.job_nominal());
    say($sformatf("%s: %s on context %0d, context %0d high", label, job.describe(), low, high));
    set_mode(mode_with_low(low));
    image_job[low] = job;
    foreach (pyramid_read[c, l]) pyramid_read[c][l] = -1;
    program_on(high, model);
    start_background(high, null, 0);
    from = cycle();
    submit_on(low, job);
    fork
      press(low, job, model, hold);
    join_none
    expect_on(low, job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    while (pressing) env.wait_cycles(1);
    stop_background(high, 200000);

    check_low_job(low, job, last_record_on(low), batches);
    measure_job(low, job, label, hold);
    check_waits(low, job, from, label);
  endtask

  function rtm_job boundary_job(string label, bit three_frame);
    rtm_job job = tex_job(label, 128, 96, 4, 2, three_frame);
    job.caps = '{8'd2, 8'd3, 8'd3, 8'd3};
    return job;
  endfunction

  // Largest sample of each step and their sum against B_sw
  function void check_sum();
    string where[4];
    longint most[4];
    longint total = 0;
    string port_where;
    longint port_most;
    string names[4] = '{"(a) command to the scheduler, APB access to the take on an idle engine",
                        "(b) RESTORE to the next low pass, end of the RESTORE to the launch",
                        "(c) low pass to SPILL, last B or end of the pass to the launch of the SPILL",
                        "(d) SPILL or low pass to the take, last B or end of the pass to the take"};
    most[0] = largest(ready_steps, where[0]);
    most[1] = largest(restore_steps, where[1]);
    most[2] = largest(spill_steps, where[2]);
    most[3] = largest(take_steps, where[3]);
    say($sformatf("samples: %0d of (a), %0d of (b), %0d of (c), %0d of (d)", ready_steps.size(),
                  restore_steps.size(), spill_steps.size(), take_steps.size()));
    foreach (most[i]) begin
      rtm_report::check(most[i] >= 0, $sformatf("step %s measured at least once", names[i]));
      say($sformatf("B_sw step %s: at most %0d cycles (%s)", names[i], most[i], where[i]));
      total += most[i] > 0 ? most[i] : 0;
    end

    // Report the bounds from the AXI handshakes alone beside them
    port_most = largest(restore_port_steps, port_where);
    say($sformatf("port bound of (b), last R beat to the first request of the pass: at most %0d cycles in %0d samples (%s)",
                  port_most, restore_port_steps.size(), port_where));
    port_most = largest(spill_port_steps, port_where);
    say($sformatf("port bound of (c), last B to the first AW less the burst start-up: at most %0d cycles in %0d samples (%s)",
                  port_most, spill_port_steps.size(), port_where));
    say($sformatf("end of a pass on the busy bits %0d to %0d cycles after its last B", end_lag_least,
                  end_lag_most));
    say($sformatf("launches: %0d datapath passes, pass_start %0d to %0d cycles after the first channel command, %0d copies",
                  datapath_launches, start_offset_least, start_offset_most, copy_launches));
    rtm_report::check(launch_problems == 0 && datapath_launches > 0 && copy_launches > 0,
                      $sformatf("every pass on the taps has one pass_start or is a copy with dma_copy high, %0d problems%s",
                                launch_problems,
                                launch_problems > 0 ? {", the first: ", first_launch_problem} : ""));

    if (chains.size() > 0) begin
      string chain_where;
      longint chain = largest(chains, chain_where);
      say($sformatf("largest chain of (b), (c) and (d) in one preemption %0d cycles, %0d with (a) (%s)",
                    chain, chain + most[0], chain_where));
    end else begin
      say("no preemption had (b) and (d) both timed");
    end
    rtm_report::check(total <= BoundaryCycles,
                      $sformatf("sum of the largest steps %0d + %0d + %0d + %0d = %0d cycles within B_sw of %0d",
                                most[0], most[1], most[2], most[3], total, BoundaryCycles));
    rtm_report::check(waits_checked > 0,
                      $sformatf("%0d waits of the high context checked against W_h, least room %0d cycles (%s)",
                                waits_checked, least_room, least_room_where));
    say($sformatf("W_h: %0d waits checked, least room to the first request %0d cycles (%s)",
                  waits_checked, least_room, least_room_where));
  endfunction

  virtual task run();
    steady_memory();
    start_watching();
    start_port_log();
    rtm_report::check(env.spad_en && rtm_spad_fits(128, 96, env.spad_kib),
                      "the build keeps a scratchpad image of the 128x96 job");

    say("commands that make an idle context ready, steady memory");
    set_mode(RTM_SCHED_EQUAL);
    for (int c = 0; c < 2; c++) idle_pushes(c);
    for (int c = 0; c < 2; c++) pop_ready(c);
    for (int c = 0; c < 2; c++) error_clear_ready(c);

    start_port_log();
    run_low(0, boundary_job("low, two-frame", 0), "context 0 low, steady memory");

    start_port_log();
    run_low(1, boundary_job("low, three-frame", env.tri_en), "context 1 low, steady memory");

    say("required memory model: 200 cycles of latency, 30 % stalls");
    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
    start_port_log();
    run_low(0, boundary_job("low, two-frame, required memory", 0), "context 0 low, required memory");

    start_port_log();
    run_low(1, boundary_job("low, three-frame, required memory, held", env.tri_en),
            "context 1 low, required memory, held over the end of level 3", 1);

    say("steady memory again");
    steady_memory();
    start_port_log();
    run_low(0, boundary_job("low, two-frame, held", 0),
            "context 0 low, steady memory, held over the end of level 3", 1);

    set_mode(RTM_SCHED_EQUAL);
    check_sum();
  endtask
endclass
