// Pass measurements do not outlive their job

class rtm_test_deadline_reset extends rtm_test_record_base;
  localparam int Width = 64;
  localparam int Height = 48;
  localparam int Margin = 1024;

  typedef enum {
    EventTake,
    EventAr,
    EventAw,
    EventB
  } event_kind_t;

  typedef struct {
    longint      cycle;
    event_kind_t kind;
    bit [31:0]   addr;
  } bus_event_t;

  bus_event_t timeline[$];

  function new(rtm_env test_env);
    super.new(test_env);
    name = "deadline_reset";
  endfunction

  // Log descriptor takes and AR, AW and B handshakes
  task watch_bus();
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.desc_fire === 1'b1) timeline.push_back('{env.sb.now, EventTake, 0});
      if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1)
        timeline.push_back('{env.sb.now, EventAr, env.axi_vif.araddr});
      if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1)
        timeline.push_back('{env.sb.now, EventAw, env.axi_vif.awaddr});
      if (env.axi_vif.bvalid === 1'b1 && env.axi_vif.bready === 1'b1)
        timeline.push_back('{env.sb.now, EventB, 0});
    end
  endtask

  // Nominal pass lengths of the deadline rule
  function longint solve0_nominal(int width, int height);
    return longint'(width) * height + rtm_plan::row_cost(height) + env.stages * (width + 21) +
        1024 + rtm_plan::solve0_fill(width, height);
  endfunction

  function longint copy_nominal(int width, int height);
    return longint'(width) * height + rtm_plan::row_cost(height) + 1024;
  endfunction

  // Fixed latency and no stalls, so that PYR takes the same time in every job
  function void steady_memory();
    env.mem.lat_min = 20;
    env.mem.lat_max = 20;
    env.mem.stall_pct = 0;
  endfunction

  // Slow enough that the level-1 solve of 128x96 outlasts the room that the
  // per-row term leaves the 64x48 job
  function void slow_memory();
    env.mem.lat_min = 800;
    env.mem.lat_max = 1000;
    env.mem.stall_pct = 60;
  endfunction

  function bit in_level1(rtm_job job, bit [31:0] addr);
    bit [31:0] low = job.work_base + rtm_work_grad_offset(job.width, job.height, 1);
    bit [31:0] high = job.work_base + rtm_work_du_offset(job.width, job.height, 1) +
        rtm_level_height(job.height, 1) * rtm_flow_stride(rtm_level_width(job.width, 1));
    return addr >= low && addr < high;
  endfunction

  // Bounds on the level-1 SOLVE0 of a job from the logged bus. The pass was
  // launched after the last B before its first G or du write and no later
  // than the first AR after that B. It lasted at least until its last write.
  function void level1_solve(rtm_job job, output longint launch_low, output longint launch_high,
                             output longint last_write, output longint taken);
    int first = -1;
    int last_b = -1;
    launch_low = -1;
    launch_high = -1;
    last_write = -1;
    taken = -1;
    foreach (timeline[i]) begin
      if (timeline[i].kind == EventTake && taken < 0) taken = timeline[i].cycle;
      if (timeline[i].kind == EventAw && in_level1(job, timeline[i].addr)) begin
        if (first < 0) first = i;
        last_write = timeline[i].cycle;
      end
      if (timeline[i].kind == EventB && first < 0) last_b = i;
    end
    if (first < 0 || last_b < 0) return;
    launch_low = timeline[last_b].cycle;
    for (int i = last_b + 1; i < timeline.size(); i++) begin
      if (timeline[i].kind == EventAr) begin
        launch_high = timeline[i].cycle;
        break;
      end
    end
  endfunction

  task run_levels(int levels);
    rtm_job probe, heavy, light;
    longint pyr_cycles, budget, launch_low, launch_high, last_write, taken;
    longint heavy_length, light_start, refusal;
    bit [31:0] status;

    phase($sformatf("%0d levels: time PYR of a %0dx%0d sequence start", levels, Width, Height));
    steady_memory();
    probe = frame_job($sformatf("PYR probe, %0d levels", levels), Width, Height, levels, 0, 0);
    probe.flags = 2'b1 << RTM_FLAG_SEQ_START;
    run_expect(probe, 1);
    pyr_cycles = longint'(env.sb.last_record[RTM_CMPL_CYCLES_LSB+:32]);

    phase($sformatf("%0d levels: 128x96 job on slow memory, no budget", levels));
    slow_memory();
    heavy = preloaded_job($sformatf("128x96 on slow memory, %0d levels", levels), 128, 96, levels,
                          1);
    timeline.delete();
    run_job(heavy);
    level1_solve(heavy, launch_low, launch_high, last_write, taken);
    heavy_length = last_write - launch_high;
    rtm_report::check(launch_high >= 0 && last_write >= 0,
                      $sformatf("128x96 level-1 solve seen (launch by %0d, last write %0d)",
                                launch_high, last_write));

    // Budget every pass of the 64x48 job at its nominal length, plus a margin
    budget = pyr_cycles + Margin;
    for (int l = levels; l >= 1; l--)
      budget += solve0_nominal(rtm_level_width(Width, l), rtm_level_height(Height, l)) +
          copy_nominal(rtm_level_width(Width, l), rtm_level_height(Height, l));
    phase($sformatf("%0d levels: %0dx%0d job, budget %0d (PYR %0d)", levels, Width, Height,
                    budget, pyr_cycles));
    steady_memory();
    light = frame_job($sformatf("64x48 after 128x96, %0d levels", levels), Width, Height, levels, 2,
                      probe.pyr_base, 1);
    light.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    light.budget = 32'(budget);
    timeline.delete();
    run_job(light);
    status = env.sb.last_record[RTM_CMPL_STATUS_LSB+:32];
    rtm_report::check(!status[RTM_CQS_DEADLINE],
                      $sformatf("%s: DEADLINE clear (CQ_STATUS 0x%08h, level %0d, pass %0d)",
                                light.describe(), status, status[RTM_CQS_DL_LEVEL_LSB+:3],
                                status[RTM_CQS_DL_PASS_LSB+:8]));
    for (int l = 1; l <= levels; l++)
      rtm_report::check(passes_at(l) == 1,
                        $sformatf("%s: one pass at level %0d (%0d)", light.describe(), l,
                                  passes_at(l)));
    rtm_report::check(longint'(env.sb.last_record[RTM_CMPL_CYCLES_LSB+:32]) <= budget,
                      $sformatf("%s: %0d cycles within the budget", light.describe(),
                                env.sb.last_record[RTM_CMPL_CYCLES_LSB+:32]));

    // Show that a kept level-1 measurement would have refused the level-1 solve
    level1_solve(light, launch_low, launch_high, last_write, taken);
    light_start = launch_low - taken;
    refusal = budget - light_start -
        copy_nominal(rtm_level_width(Width, 1), rtm_level_height(Height, 1));
    rtm_report::note($sformatf("128x96 level-1 solve of at least %0d cycles, refusal above %0d",
                               heavy_length, refusal));
    rtm_report::check(launch_low >= 0 && taken >= 0 && heavy_length > refusal,
                      $sformatf({"test sensitive: 128x96 level-1 solve of at least %0d cycles ",
                                 "refuses a 64x48 level-1 solve launched after cycle %0d ",
                                 "if it is above %0d"}, heavy_length, light_start, refusal));
  endtask

  virtual task run();
    fork
      watch_bus();
    join_none
    run_levels(1);
    run_levels(2);
  endtask
endclass
