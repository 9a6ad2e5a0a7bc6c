// One-cycle resets from power-up and in mid-traffic

class rtm_test_reset_one_cycle extends rtm_test_pair_base;
  localparam int Width = 32;
  localparam int Height = 40;

  // STATUS after reset: idle, drained, empty queues, nothing preempted
  localparam bit [31:0] StatusMask = (32'd1 << RTM_STATUS_BUSY) | (32'd1 << RTM_STATUS_HALTED) |
      (32'd1 << RTM_STATUS_DRAINED) | (32'd1 << RTM_STATUS_ABORTING) |
      (32'hF << RTM_STATUS_DQ_COUNT_LSB) | (32'hF << RTM_STATUS_CQ_COUNT_LSB) |
      (32'd1 << RTM_STATUS_PREEMPTED);
  localparam bit [31:0] StatusReset = 32'd1 << RTM_STATUS_DRAINED;

  int power_up;
  int seed = 1;

  function new(rtm_env test_env, string test_name);
    super.new(test_env);
    name = test_name;
    power_up = test_name.substr(test_name.len() - 1, test_name.len() - 1).atoi();
    power_up_cycles = 0;
  endfunction

  function rtm_job small_job(string label);
    rtm_job job = case_job(label, "dtex", Width, Height, 3, 3);
    return job;
  endfunction

  // Read STATUS of a page in the first cycle after reset, then GSTATUS
  task first_access(int ctx, string what);
    bit [31:0] data;
    bit slverr;
    env.apb.setup(1'b0, env.page(ctx, RTM_REG_STATUS), 0, 4'h0);
    @(posedge env.sys.clk);
    env.apb.finish(data, slverr);
    rtm_report::check(!slverr && (data & StatusMask) == StatusReset,
                      $sformatf("%s: STATUS of context %0d read in the first cycle after reset 0x%08h, PSLVERR %0b",
                                what, ctx, data, slverr));
    env.read_gstatus(data);
    rtm_report::check(data[RTM_GSTATUS_DRAINED] && !data[RTM_GSTATUS_RUNNING],
                      $sformatf("%s: GSTATUS 0x%08h drained and not running", what, data));
  endtask

  task run_on(rtm_job job, int ctx);
    env.submit(job, 0, ctx);
    env.expect_record(job, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout, ctx);
    check_caps(job);
  endtask

  // Reset for one clock while a job of ctx has reads in flight, early in the
  // job or in a split SOLVE, then access the page and run a new job
  task cut_job(int ctx, bit in_solve);
    string where = in_solve ? "a split SOLVE" : "the first passes";
    string what = $sformatf("reset of one clock in %s of context %0d", where, ctx);
    rtm_job victim = small_job($sformatf("cut in %s", where));
    rtm_job after = small_job("after the reset");

    phase(what);
    env.submit(victim, 0, ctx);
    if (in_solve) begin
      wait_write_id(16 * ctx + int'(RTM_CH_WR4), 100_000, what);
      wait_reads_in_flight($urandom_range(0, 40), 20_000, what);
    end else begin
      wait_reads_in_flight($urandom_range(20, 300), 20_000, what);
    end
    env.reset_block(0);
    first_access(ctx, what);

    phase($sformatf("a job of context %0d after the %s", ctx, what));
    run_on(after, ctx);
  endtask

  virtual task run();
    // Access the page in the first cycle after the power-up reset of one clock
    phase("STATUS and GSTATUS after a power-up reset of one clock");
    first_access(0, $sformatf("power-up %0d", power_up));

    busy_memory();
    require_pair();

    // Draw the cut points of each power-up apart
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(10 * seed + power_up));

    phase("a job after the power-up reset");
    run_on(small_job("after power-up"), 0);

    cut_job(0, 0);
    cut_job(1, 1);
    cut_job(0, 1);
    cut_job(1, 0);
  endtask
endclass
