// CQ_CYCLES of jobs that the deadline ends after PYR without flow

class rtm_test_no_flow_cycles extends rtm_test_directed;
  typedef struct {
    int width;
    int height;
    int levels;
  } shape_t;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "deadline_no_flow_cycles";
  endfunction

  function void required_memory();
    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
  endfunction

  // The 32 x 32 frames come from the shared case generator and the others
  // from the directed one. A budget of one cycle refuses the first pass at the coarsest level, so
  // PYR is the only pass and its last write response ends the job's time
  task run_shape(shape_t shape);
    string label = $sformatf("%0dx%0d", shape.width, shape.height);
    rtm_job job = shape.width == 32 ? tex_job(label, shape.width, shape.height, shape.levels, 2) :
        case_job(label, "dtex", shape.width, shape.height, shape.levels, 2);
    bit [31:0] status;
    longint cycles;
    longint response = 0;
    longint record = 0;
    job.budget = 1;
    phase($sformatf("%0dx%0d, %0d level%s, caps of 2, BUDGET 1", shape.width, shape.height,
                    shape.levels, shape.levels > 1 ? "s" : ""));
    run_job(job);
    status = last_status();
    cycles = last_cycles();
    response = env.sb.last_job_response;
    record = env.sb.last_job_cycles;
    rtm_report::check(status[RTM_CQS_DEADLINE] && status[RTM_CQS_NO_FLOW] &&
                      int'(status[RTM_CQS_DL_LEVEL_LSB+:3]) == shape.levels &&
                      int'(status[RTM_CQS_DL_PASS_LSB+:8]) == 0 &&
                      env.sb.last_record[RTM_CMPL_PASSES_LSB+:32] == 0,
                      $sformatf("%s: DEADLINE and NO_FLOW at level %0d before its first pass, no pass counted (CQ_STATUS 0x%08h, CQ_PASSES 0x%08h)",
                                job.describe(), shape.levels, status,
                                env.sb.last_record[RTM_CMPL_PASSES_LSB+:32]));
    rtm_report::check(env.sb.last_preemptions == 0,
                      $sformatf("%s: never preempted (%0d preemptions on the taps)", job.describe(),
                                env.sb.last_preemptions));
    rtm_report::note($sformatf("%s: CQ_CYCLES %0d, last write response %0d cycles after the take, record at %0d",
                               job.describe(), cycles, response, record));
    rtm_report::check(cycles >= response - env.sb.cycle_slack &&
                      cycles <= response + env.sb.cycle_slack,
                      $sformatf("%s: CQ_CYCLES %0d within %0d cycles of the last write response at %0d",
                                job.describe(), cycles, env.sb.cycle_slack, response));
  endtask

  virtual task run();
    shape_t shapes[$];
    required_memory();
    shapes.push_back('{7, 7, 1});
    shapes.push_back('{13, 13, 1});
    shapes.push_back('{13, 13, 2});
    shapes.push_back('{16, 14, 2});
    shapes.push_back('{20, 13, 1});
    shapes.push_back('{25, 25, 2});
    shapes.push_back('{31, 26, 1});
    shapes.push_back('{27, 29, 2});
    shapes.push_back('{32, 32, 1});
    shapes.push_back('{32, 32, 2});
    foreach (shapes[i]) run_shape(shapes[i]);
  endtask
endclass
