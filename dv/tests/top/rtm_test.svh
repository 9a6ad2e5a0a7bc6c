// Common steps of the top-level tests

class rtm_test;
  rtm_env env;
  string  name = "base";

  // Cycles a small job may take before the test gives up on it
  int unsigned job_timeout = 400_000;

  // Clocks of the power-up reset after its first edge
  int unsigned power_up_cycles = 10;

  function new(rtm_env test_env);
    env = test_env;
  endfunction

  virtual task run();
  endtask

  task phase(string what);
    rtm_report::note($sformatf("%s: %s", name, what));
  endtask

  // Random latency and backpressure on every channel
  function void busy_memory();
    env.mem.lat_min = 1;
    env.mem.lat_max = 60;
    env.mem.stall_pct = 25;
  endfunction

  // Two frames in memory and the first one's pyramid preloaded
  function rtm_job preloaded_job(string label, int width, int height, int levels, int cap,
                                 int frame = 1);
    bit [31:0] prev_in, prev_stride, cur_in, cur_stride, prev_pyr;
    rtm_job job;
    env.place_frame(width, height, frame - 1, prev_in, prev_stride);
    env.place_frame(width, height, frame, cur_in, cur_stride);
    prev_pyr = env.alloc(rtm_pyramid_bytes(width, height, levels));
    env.preload_pyramid(prev_in, prev_stride, width, height, levels, prev_pyr);
    job = env.new_job(label, width, height, levels, cur_in, cur_stride, prev_pyr);
    job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    for (int l = 0; l < 4; l++) job.caps[l] = 8'(cap);
    return job;
  endfunction

  // A sequence-start job that only builds a pyramid
  function rtm_job pyramid_job(string label, int width, int height, int levels);
    bit [31:0] in_base, in_stride;
    rtm_job job;
    env.place_frame(width, height, 0, in_base, in_stride);
    job = env.new_job(label, width, height, levels, in_base, in_stride, 0);
    job.flags = 2'b1 << RTM_FLAG_SEQ_START;
    return job;
  endfunction

  task read_field(bit [11:0] addr, int lsb, int width, output int value);
    bit [31:0] data;
    env.apb.read(addr, data);
    value = int'((data >> lsb) & ((32'd1 << width) - 1));
  endtask

  // Poll STATUS until the engine is idle with an empty descriptor queue
  task wait_idle(int unsigned timeout, string what);
    bit [31:0] status;
    longint deadline = env.sb.now + timeout;
    do begin
      env.read_status(status);
      if (!status[RTM_STATUS_BUSY] && status[RTM_STATUS_DQ_COUNT_LSB+:4] == 0) break;
      env.wait_cycles(32);
    end while (env.sb.now < deadline);
    rtm_report::check(!status[RTM_STATUS_BUSY] && status[RTM_STATUS_DQ_COUNT_LSB+:4] == 0,
                      $sformatf("%s: engine idle within %0d cycles (STATUS 0x%08h)", what,
                                timeout, status));
  endtask

  // Wait until the memory has reads in flight, after at least min_cycles
  task wait_reads_in_flight(int unsigned min_cycles, int unsigned timeout, string what);
    longint deadline;
    env.wait_cycles(min_cycles);
    deadline = env.sb.now + timeout;
    while (env.mem.reads_outstanding() == 0 && env.sb.now < deadline) env.wait_cycles(1);
    rtm_report::check(env.mem.reads_outstanding() > 0,
                      $sformatf("%s: reads in flight (%0d bursts)", what,
                                env.mem.reads_outstanding()));
  endtask

  // Submit one job and check that it completes
  task run_job(rtm_job job, int outcome = RTM_OUT_DONE, int err_code = RTM_ERR_NONE);
    env.submit(job);
    env.expect_record(job, outcome, err_code, job_timeout);
  endtask

  // Read in the first cycle after a reset; call right after reset_block
  task first_cycle_read(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    bit slverr;
    env.apb.setup(1'b0, addr, 0, 4'h0);
    @(posedge env.sys.clk);
    env.apb.finish(data, slverr);
    rtm_report::check(!slverr && data == expected,
                      $sformatf("%s: read 0x%08h in the first cycle after reset, expected 0x%08h",
                                what, data, expected));
  endtask

  // Check the sequence-start and no-flow flags of the last record
  function void expect_start_flags(rtm_job job, bit sequence_start);
    bit [31:0] status = env.sb.last_record[RTM_CMPL_STATUS_LSB+:32];
    string expected = "clear";
    if (sequence_start) expected = "set";
    rtm_report::check(status[RTM_CQS_SEQ_START] == sequence_start &&
                      status[RTM_CQS_NO_FLOW] == sequence_start,
                      $sformatf("%s: SEQ_START and NO_FLOW %s (CQ_STATUS 0x%08h)", job.describe(),
                                expected, status));
  endfunction
endclass
