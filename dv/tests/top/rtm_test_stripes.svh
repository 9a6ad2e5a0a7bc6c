// Column stripes on a short chain line

class rtm_test_stripe_base extends rtm_test_directed;
  function new(rtm_env test_env);
    super.new(test_env);
  endfunction

  // Stop a test that would run on a build where these sizes do not stripe
  function void require_stripes(int width, int levels);
    for (int l = 1; l <= levels; l++)
      rtm_report::check(rtm_level_width(width, l) > env.stripe_w,
                        $sformatf("level %0d of width %0d is striped on a %0d-pixel chain", l,
                                  rtm_level_width(width, l), env.stripe_w));
  endfunction

  function rtm_job stripe_job(string label, int width, int height, int levels, bit [7:0] caps[4],
                              bit three_frame = 0);
    rtm_job job = case_job(label, "dtex", width, height, levels, 1, three_frame);
    job.caps = caps;
    return job;
  endfunction

  // Run a job and check that every level ran its cap
  task run_capped(rtm_job job);
    run_job(job);
    for (int l = 1; l <= job.levels; l++)
      rtm_report::check(passes_at(l) == int'(job.caps[l-1]),
                        $sformatf("%s: %0d passes counted at level %0d, cap %0d", job.describe(),
                                  passes_at(l), l, job.caps[l-1]));
  endtask
endclass

class rtm_test_stripe_levels extends rtm_test_stripe_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "stripe_levels";
  endfunction

  virtual task run();
    busy_memory();

    phase("two levels, 97 and 49 columns, last stripes one column wide");
    require_stripes(194, 2);
    run_capped(stripe_job("two striped levels", 194, 40, 2, '{8'd3, 8'd2, 8'd0, 8'd0}));

    phase("three levels, 161, 81 and 41 columns");
    require_stripes(322, 3);
    run_capped(stripe_job("three striped levels", 322, 40, 3, '{8'd2, 8'd1, 8'd4, 8'd0}));

    phase("four levels, a cap of zero at the striped level 2");
    require_stripes(344, 3);
    run_capped(stripe_job("zero cap at level 2", 344, 56, 4, '{8'd2, 8'd0, 8'd3, 8'd2}));

    phase("four levels, caps of zero at levels 1 and 3");
    run_capped(stripe_job("zero caps at levels 1 and 3", 344, 56, 4, '{8'd0, 8'd2, 8'd0, 8'd1}));

    phase("largest cap at a striped level");
    run_capped(stripe_job("largest cap", 194, 40, 2,
                          '{8'(512 / env.stages), 8'd1, 8'd0, 8'd0}));

    phase("three-frame mode on two striped levels");
    run_capped(stripe_job("three frames", 194, 40, 2, '{8'd2, 8'd3, 8'd0, 8'd0}, 1));
  endtask
endclass

class rtm_test_stripe_early_stop extends rtm_test_stripe_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "stripe_early_stop";
  endfunction

  task run_thresh(string label, bit [15:0] thresh, int cap, bit stops);
    rtm_job job = stripe_job(label, 322, 40, 3, '{8'(cap), 8'(cap), 8'(cap), 8'd0});
    job.thresh = thresh;
    run_job(job);
    for (int l = 1; l <= 3; l++) begin
      int expected = stops ? 1 : cap;
      rtm_report::check(early_mask()[l-1] == stops && passes_at(l) == expected,
                        $sformatf("%s: level %0d EARLY %0b after %0d passes (%0b after %0d expected)",
                                  job.describe(), l, early_mask()[l-1], passes_at(l), stops,
                                  expected));
    end
  endtask

  virtual task run();
    busy_memory();
    require_stripes(322, 3);
    phase("THRESH 0 runs every striped level to its cap");
    run_thresh("THRESH 0", 16'd0, 3, 0);
    phase("largest THRESH stops every striped level after its first SOLVE");
    run_thresh("THRESH 0xFFFF", 16'hFFFF, 3, 1);
    phase("largest THRESH with a cap of 1: the last striped pass is tested");
    run_thresh("THRESH 0xFFFF cap 1", 16'hFFFF, 1, 1);
  endtask
endclass

class rtm_test_stripe_deadline extends rtm_test_stripe_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "stripe_deadline";
  endfunction

  virtual task run();
    rtm_job job;
    longint start[5];
    longint budgets[$];
    int striped_refusals = 0;
    int mid_level = 0;

    busy_memory();
    require_stripes(344, 3);

    // Nominal start of each level from the spec's pass lengths
    job = stripe_job("nominal plan", 344, 56, 4, '{8'd3, 8'd3, 8'd3, 8'd3});
    start[4] = pyr_nominal(job);
    for (int l = 4; l >= 1; l--) begin
      longint next = start[l] + level_nominal(job, l);
      if (l > 1) start[l-1] = next;
      else start[0] = next;
    end
    rtm_report::note($sformatf("nominal starts: level 4 %0d, 3 %0d, 2 %0d, 1 %0d, end %0d",
                               start[4], start[3], start[2], start[1], start[0]));

    // Refusals spread over levels 3 to 1: a check adds one pass and the write-out to its time
    for (int l = 3; l >= 1; l--) begin
      longint span = (l > 1 ? start[l-1] : start[0]) - start[l];
      longint write_out = 0;
      for (int finer = l; finer >= 1; finer--)
        write_out += copy_nominal(rtm_level_width(job.width, finer),
                                  rtm_level_height(job.height, finer));
      for (int k = 1; k <= 3; k++)
        budgets.push_back(start[l] + span * k / 4 + write_out +
                          striped_solve_nominal(rtm_level_width(job.width, l),
                                                rtm_level_height(job.height, l)));
    end

    foreach (budgets[i]) begin
      bit [31:0] status;
      int level;
      longint allowed;
      job = stripe_job($sformatf("budget %0d", budgets[i]), 344, 56, 4,
                       '{8'd3, 8'd3, 8'd3, 8'd3});
      job.budget = 32'(budgets[i]);
      allowed = overrun_limit(job);
      phase($sformatf("deadline with a budget of %0d cycles", budgets[i]));
      run_job(job);
      status = last_status();
      level = int'(status[RTM_CQS_DL_LEVEL_LSB+:3]);
      rtm_report::note($sformatf("budget %0d: %0d cycles, DEADLINE %0b at level %0d after %0d passes",
                                 budgets[i], last_cycles(), status[RTM_CQS_DEADLINE], level,
                                 status[RTM_CQS_DL_PASS_LSB+:8]));
      rtm_report::check(last_cycles() <= budgets[i] + allowed,
                        $sformatf({"%s: %0d cycles within the budget plus %0d, the longer of PYR ",
                                   "and the longest level-1 pass"}, job.describe(), last_cycles(),
                                  allowed));
      if (status[RTM_CQS_DEADLINE] && level >= 1 && level <= 3) begin
        striped_refusals++;
        if (status[RTM_CQS_DL_PASS_LSB+:8] != 0) mid_level++;
      end
    end
    rtm_report::check(striped_refusals > 0 && mid_level > 0,
                      $sformatf({"the sweep refused passes at striped levels (%0d budgets), ",
                                 "%0d of them after a striped SOLVE"}, striped_refusals, mid_level));
  endtask
endclass

class rtm_test_stripe_abort_reset extends rtm_test_stripe_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "stripe_abort_reset";
  endfunction

  // Wait for a write to the second du plane of level 1 beyond the first stripe
  task wait_second_plane(rtm_job job, int unsigned timeout, string what);
    bit [31:0] low = work_du2(job, 1);
    bit [31:0] high = work_end(job, 1);
    bit [31:0] stride = rtm_flow_stride(rtm_level_width(job.width, 1));
    longint deadline = env.sb.now + timeout;
    bit seen = 0;
    while (!seen && env.sb.now < deadline) begin
      @(posedge env.sys.clk);
      if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1 &&
          env.axi_vif.awaddr >= low && env.axi_vif.awaddr < high)
        seen = (env.axi_vif.awaddr - low) % stride >= 4 * stripe_core();
    end
    rtm_report::check(seen, $sformatf("%s: write to the second du plane of level 1 past stripe 0",
                                      what));
  endtask

  virtual task run();
    rtm_job victim, after;

    busy_memory();
    require_stripes(344, 3);

    phase("abort in the second stripe of the second level-1 SOLVE");
    victim = stripe_job("aborted mid-stripe", 344, 56, 4, '{8'd3, 8'd1, 8'd1, 8'd1});
    env.submit(victim);
    wait_second_plane(victim, 400000, "before the abort");
    wait_reads_in_flight($urandom_range(0, 100), 20000, "before the abort");
    abort_and_drain(victim, "abort mid-stripe");

    phase("a striped job completes after the abort");
    after = stripe_job("after the abort", 344, 56, 4, '{8'd2, 8'd1, 8'd1, 8'd1});
    run_capped(after);

    phase("reset in the second stripe of the second level-1 SOLVE");
    victim = stripe_job("cut by reset mid-stripe", 344, 56, 4, '{8'd3, 8'd1, 8'd1, 8'd1});
    env.submit(victim);
    wait_second_plane(victim, 400000, "before the reset");
    wait_reads_in_flight($urandom_range(0, 100), 20000, "before the reset");
    reset_and_check("reset mid-stripe");

    phase("a striped job completes after the reset");
    after = stripe_job("after the reset", 344, 56, 4, '{8'd2, 8'd1, 8'd1, 8'd1});
    run_capped(after);
  endtask
endclass

// Striped flow against the model of an unstriped build (design review R5)
class rtm_test_stripe_vs_unstriped extends rtm_test_stripe_base;
  string model_run = "";

  function new(rtm_env test_env);
    super.new(test_env);
    name = "stripe_vs_unstriped";
    void'($value$plusargs("MODEL_RUN=%s", model_run));
  endfunction

  // Read an unpadded plane file into bytes
  function int read_file(string path, int bytes, ref byte unsigned data[]);
    int fd = $fopen(path, "rb");
    int count = 0;
    data = new[bytes];
    if (fd == 0) return -1;
    while (count < bytes) begin
      int value = $fgetc(fd);
      if (value < 0) break;
      data[count++] = byte'(value);
    end
    $fclose(fd);
    return count;
  endfunction

  function byte unsigned mem_byte(bit [31:0] addr);
    bit [31:0] word = mem_word(addr & ~32'd3);
    return word[8*addr[1:0]+:8];
  endfunction

  task compare(string label, int width, int height, int levels, bit [7:0] caps[4],
               bit [15:0] thresh);
    rtm_job job;
    string flow_path, conf_path, command;
    byte unsigned flow[], conf[];
    int width1 = rtm_level_width(width, 1);
    int height1 = rtm_level_height(height, 1);
    int status, first_bad;

    phase($sformatf("%s: %0dx%0d, %0d levels, THRESH 0x%04h", label, width, height, levels,
                    thresh));
    job = stripe_job(label, width, height, levels, caps);
    job.thresh = thresh;
    run_job(job);

    // Run the model of an unstriped build with the same stages on the same frames
    flow_path = $sformatf("%s/unstriped_%0d.flow", env.cases_dir, job.tag);
    conf_path = $sformatf("%s/unstriped_%0d.conf", env.cases_dir, job.tag);
    command = $sformatf({"%s --width %0d --height %0d --levels %0d --caps %0d,%0d,%0d,%0d ",
                         "--stages %0d --thresh %0d --alpha2 %0d --prev %s --cur %s ",
                         "--flow %s --conf %s"}, model_run, width, height, levels, caps[0],
                        caps[1], caps[2], caps[3], env.stages, thresh, job.alpha2,
                        directed_path("dtex", width, height, 0),
                        directed_path("dtex", width, height, 1), flow_path, conf_path);
    status = (model_run == "") ? -1 : $system(command);
    rtm_report::check(status == 0, $sformatf("unstriped model run (status %0d): %s", status,
                                             command));
    if (status != 0) return;
    rtm_report::check(read_file(flow_path, 4 * width1 * height1, flow) == 4 * width1 * height1,
                      $sformatf("read %s", flow_path));
    rtm_report::check(read_file(conf_path, width1 * height1, conf) == width1 * height1,
                      $sformatf("read %s", conf_path));

    // Compare the output planes byte for byte
    first_bad = -1;
    for (int i = 0; i < 4 * width1 * height1 && first_bad < 0; i++)
      if (mem_byte(job.flow_base + (i / (4 * width1)) * job.flow_stride + i % (4 * width1)) !==
          flow[i])
        first_bad = i;
    rtm_report::check(first_bad < 0,
                      $sformatf("%s: striped output flow equals the unstriped model (first difference at pixel %0d)",
                                job.describe(), first_bad / 4));
    first_bad = -1;
    for (int i = 0; i < width1 * height1 && first_bad < 0; i++)
      if (mem_byte(job.conf_base + (i / width1) * job.conf_stride + i % width1) !== conf[i])
        first_bad = i;
    rtm_report::check(first_bad < 0,
                      $sformatf("%s: striped confidence equals the unstriped model (first difference at pixel %0d)",
                                job.describe(), first_bad));
  endtask

  virtual task run();
    busy_memory();
    require_stripes(194, 2);
    compare("two levels, caps 3 and 2", 194, 40, 2, '{8'd3, 8'd2, 8'd0, 8'd0}, 16'd0);
    compare("three levels, caps 2, 4, 1", 322, 40, 3, '{8'd2, 8'd4, 8'd1, 8'd0}, 16'd0);
    compare("four levels with a cap of zero", 344, 56, 4, '{8'd2, 8'd0, 8'd2, 8'd1}, 16'd0);
    compare("early stop on the first pass", 322, 40, 3, '{8'd3, 8'd3, 8'd3, 8'd0}, 16'hFFFF);
  endtask
endclass
