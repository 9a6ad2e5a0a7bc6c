// Two solver chains: joined passes, reset and abort, deadline, width limit and stripes

class rtm_test_pair_base extends rtm_test_directed;
  function new(rtm_env test_env);
    super.new(test_env);
  endfunction

  // Stop a test that would run on a build of one chain
  function void require_pair();
    rtm_report::check(env.chains == 2, $sformatf("build of two chains (CHAINS %0d)", env.chains));
  endfunction

  function string division(int width);
    rtm_split_t part = rtm_split_range(width, 0, width - 1);
    if (!part.split) return $sformatf("%0d columns on chain 0 alone", width);
    return $sformatf("%0d columns cut at %0d, ranges of %0d and %0d columns lagging %0d and %0d columns",
                     width, part.cut, part.feed0_end, width - part.feed1_start,
                     rtm_chain_delta(part.feed0_end), rtm_chain_delta(width - part.feed1_start));
  endfunction

  // Wait for an AW of one ID, so that a pass of the expected kind runs
  task wait_write_id(int id, int unsigned timeout, string what);
    longint deadline = env.sb.now + timeout;
    bit seen = 0;
    while (!seen && env.sb.now < deadline) begin
      @(posedge env.sys.clk);
      seen = env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1 &&
          env.axi_vif.awid == 5'(id);
    end
    rtm_report::check(seen, $sformatf("%s: AW on ID %0d within %0d cycles", what, id, timeout));
  endtask

  // Check that every level ran its cap
  function void check_caps(rtm_job job);
    for (int l = 1; l <= job.levels; l++)
      rtm_report::check(passes_at(l) == int'(job.caps[l-1]),
                        $sformatf("%s: %0d passes counted at level %0d, cap %0d", job.describe(),
                                  passes_at(l), l, job.caps[l-1]));
  endfunction
endclass

// Fused final passes where the chains take ranges of unequal width and lag
// their input by part of a row (design review R23)
class rtm_test_pair_final_lag extends rtm_test_pair_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "pair_final_lag";
    job_timeout = 1_500_000;
  endfunction

  virtual task run();
    int widths[4] = '{200, 330, 600, 1000};
    int heights[4] = '{96, 96, 100, 100};
    busy_memory();
    require_pair();
    foreach (widths[i]) begin
      int width1 = rtm_level_width(widths[i], 1);
      rtm_job job;
      rtm_report::check(rtm_coverage::lag_part_row(width1),
                        $sformatf("level 1 of %0d rows: %s", rtm_level_height(heights[i], 1),
                                  division(width1)));

      // Caps of 2 join SOLVE0 and FINAL; 3 put a split SOLVE between them
      job = case_job($sformatf("final lag %0d", i), "dtex", widths[i], heights[i], 2, 2);
      job.caps = '{8'(2 + i % 2), 8'(3 - i % 2), 8'd0, 8'd0};
      phase($sformatf("%0dx%0d, caps %0d and %0d, level 2: %s", widths[i], heights[i],
                      job.caps[0], job.caps[1], division(rtm_level_width(widths[i], 2))));
      run_job(job);
      check_caps(job);
    end
  endtask
endclass

// Reset and abort while both chains work: in a split SOLVE, seen by its
// first WR4 burst, and in a joined FINAL at level 1, seen by its output flow
class rtm_test_pair_reset_abort extends rtm_test_pair_base;
  localparam int Width = 200;
  localparam int Height = 96;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "pair_reset_abort";
    job_timeout = 1_000_000;
  endfunction

  function rtm_job pair_job(string label);
    rtm_job job = case_job(label, "dtex", Width, Height, 2, 3);
    job.caps = '{8'd3, 8'd3, 8'd0, 8'd0};
    return job;
  endfunction

  task cut_job(bit by_reset, int id, string where);
    rtm_job victim = pair_job($sformatf("%s in %s", by_reset ? "reset" : "abort", where));
    rtm_job after;
    string what = $sformatf("%s in %s", by_reset ? "reset" : "abort", where);
    phase(what);
    env.submit(victim);
    wait_write_id(id, 600_000, what);
    wait_reads_in_flight($urandom_range(20, 400), 20_000, what);
    if (by_reset) reset_and_check(what);
    else abort_and_drain(victim, what);

    phase($sformatf("a job completes after the %s", by_reset ? "reset" : "abort"));
    after = pair_job($sformatf("after the %s", what));
    run_job(after);
    check_caps(after);
  endtask

  virtual task run();
    busy_memory();
    require_pair();
    rtm_report::check(rtm_split_range(rtm_level_width(Width, 1), 0,
                                      rtm_level_width(Width, 1) - 1).split,
                      $sformatf("level 1 split: %s", division(rtm_level_width(Width, 1))));
    cut_job(0, RTM_CH_WR4, "a split SOLVE");
    cut_job(1, RTM_CH_WR4, "a split SOLVE");
    cut_job(0, RTM_CH_WR2, "the joined FINAL at level 1");
    cut_job(1, RTM_CH_WR2, "the joined FINAL at level 1");
  endtask
endclass

// Deadline sweep over full-width split passes with the memory model of the
// deadline rule (design review R25). The scoreboard applies the rule at
// every check of each job and its bound on the job length.
class rtm_test_pair_deadline extends rtm_test_pair_base;
  localparam int Width = 1920;
  localparam int Height = 96;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "pair_deadline";
    job_timeout = 2_000_000;
  endfunction

  function rtm_job sweep_job(string label);
    rtm_job job = case_job(label, "dtex", Width, Height, 2, 4);
    job.caps = '{8'd4, 8'd4, 8'd0, 8'd0};
    return job;
  endfunction

  virtual task run();
    rtm_job job;
    rtm_plan plan;
    longint nominal_end;
    int refusals[3] = '{0, 0, 0};

    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.stall_pct = 30;
    env.sb.memory_nominal = 1;
    require_pair();

    // Without a budget, for the pass times of the job
    phase($sformatf("%0dx%0d, caps 4 and 4, no budget", Width, Height));
    job = sweep_job("no budget");
    run_job(job);
    plan = new(env.stages, job, env.chain_w);
    nominal_end = plan.job_nominal();
    phase($sformatf("job %0d cycles, nominal %0d, level-1 SOLVE nominal %0d (one-pixel formula %0d)",
                    last_cycles(), nominal_end, plan.nominal(RTM_PASS_SOLVE, 1),
                    iterate_nominal(rtm_level_width(Width, 1), rtm_level_height(Height, 1))));

    // Budgets from a sixth of the nominal job to five sixths
    for (int k = 1; k <= 5; k++) begin
      bit [31:0] status;
      longint budget = nominal_end * k / 6;
      job = sweep_job($sformatf("budget %0d", budget));
      job.budget = 32'(budget);
      phase($sformatf("budget %0d cycles", budget));
      run_job(job);
      status = last_status();
      if (status[RTM_CQS_DEADLINE]) refusals[int'(status[RTM_CQS_DL_LEVEL_LSB+:3]) % 3]++;
      rtm_report::note($sformatf("budget %0d: %0d cycles, DEADLINE %0b at level %0d after %0d passes",
                                 budget, last_cycles(), status[RTM_CQS_DEADLINE],
                                 status[RTM_CQS_DL_LEVEL_LSB+:3], status[RTM_CQS_DL_PASS_LSB+:8]));
    end
    rtm_report::check(refusals[1] > 0 && refusals[2] > 0,
                      $sformatf("refusals at level 1 (%0d) and level 2 (%0d)", refusals[1],
                                refusals[2]));
  endtask
endclass

// Widths at the pair's limit and one past it, on a build that cannot stripe (design review R24)
class rtm_test_pair_limit extends rtm_test_pair_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "pair_limit";
  endfunction

  // The descriptor check refuses the job before any read, so it needs no frames
  task refused(int width, int height, int levels);
    bit [31:0] in_stride = rtm_luma_stride(width);
    rtm_job job = env.new_job($sformatf("%0d columns", width), width, height, levels,
                              env.alloc(in_stride * height), in_stride,
                              env.alloc(rtm_pyramid_bytes(width, height, levels)));
    job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    phase($sformatf("%0dx%0d: level 1 of %0d columns, past the pair's %0d", width, height,
                    rtm_level_width(width, 1), env.pair_w));
    rtm_report::check(rtm_expected_error(job, env.stages, env.line_w, env.tri_en, env.post_en) ==
                      RTM_ERR_SIZE, $sformatf("%s: size error expected", job.describe()));
    env.submit(job);
    env.expect_record(job, RTM_OUT_ERROR, RTM_ERR_SIZE, 4000);
    env.apb.write(RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
  endtask

  task accepted(int width, int height, int levels, int cap);
    rtm_job job = case_job($sformatf("%0d columns", width), "dtex", width, height, levels, cap);
    phase($sformatf("%0dx%0d: level 1 of %0d columns, %s", width, height,
                    rtm_level_width(width, 1), division(rtm_level_width(width, 1))));
    run_job(job);
    check_caps(job);
  endtask

  virtual task run();
    busy_memory();
    require_pair();
    rtm_report::check(env.pair_w == 16 && !rtm_build::can_stripe(),
                      $sformatf("pair of 16 columns that cannot stripe (%0d, %0d stages)",
                                env.pair_w, env.stages));
    accepted(32, 40, 3, 3);
    accepted(31, 40, 3, 2);
    refused(33, 40, 3);
    accepted(32, 40, 2, 4);
    refused(2 * env.line_w, 40, 1);
  endtask
endclass

// Stripes divided between the chains against the model of an unstriped
// one-chain build, with early stop (design review R24)
class rtm_test_chain_stripe_vs_unstriped extends rtm_test_stripe_vs_unstriped;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "chain_stripe_vs_unstriped";
  endfunction

  virtual task run();
    busy_memory();
    rtm_report::check(env.chains == 2 && (env.chain_w - env.stages) % 8 != 0,
                      $sformatf("two chains with CHAIN_W - STAGES = %0d, not a multiple of 8",
                                env.chain_w - env.stages));
    require_stripes(400, 2);
    compare("levels 1 and 2 striped, every stripe split", 400, 40, 3,
            '{8'd3, 8'd2, 8'd2, 8'd0}, 16'd0);
    compare("last stripes on chain 0 alone", 328, 40, 3, '{8'd2, 8'd3, 8'd1, 8'd0}, 16'd0);
    compare("early stop on the first pass", 400, 40, 3, '{8'd3, 8'd3, 8'd3, 8'd0}, 16'hFFFF);
  endtask
endclass

// Every level layout of the striped two-chain build to its cap
class rtm_test_chain_stripe_levels extends rtm_test_stripe_base;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "chain_stripe_levels";
  endfunction

  virtual task run();
    busy_memory();
    require_stripes(400, 2);
    phase("three levels, a cap of zero at striped level 2");
    run_capped(stripe_job("zero cap at level 2", 400, 40, 3, '{8'd2, 8'd0, 8'd3, 8'd0}));
    phase("three-frame mode, last stripes on chain 0 alone");
    run_capped(stripe_job("three frames", 328, 40, 2, '{8'd2, 8'd4, 8'd0, 8'd0}, 1));
    phase("largest cap at a striped level");
    run_capped(stripe_job("largest cap", 328, 40, 1, '{8'(512 / env.stages), 8'd0, 8'd0, 8'd0}));
  endtask
endclass
