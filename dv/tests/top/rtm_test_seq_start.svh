// Sequence start and the previous-pyramid record

// Steps shared by the pyramid record tests
class rtm_test_record_base extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
  endfunction

  // A job on one case frame, naming prev_base as its previous pyramid
  function rtm_job frame_job(string label, int width, int height, int levels, int frame,
                             bit [31:0] prev_base, int cap = 2);
    bit [31:0] in_base, in_stride;
    rtm_job job;
    env.place_frame(width, height, frame, in_base, in_stride);
    job = env.new_job(label, width, height, levels, in_base, in_stride, prev_base);
    job.flags = 0;
    for (int l = 0; l < 4; l++) job.caps[l] = 8'(cap);
    return job;
  endfunction

  // A previous pyramid that is valid in memory but was never built by the engine
  function bit [31:0] preloaded_pyramid(int width, int height, int levels, int frame);
    bit [31:0] in_base, in_stride, pyr_base;
    env.place_frame(width, height, frame, in_base, in_stride);
    pyr_base = env.alloc(rtm_pyramid_bytes(width, height, levels));
    env.preload_pyramid(in_base, in_stride, width, height, levels, pyr_base);
    return pyr_base;
  endfunction

  function int passes_at(int level);
    return int'(env.sb.last_record[RTM_CMPL_PASSES_LSB+8*(level-1)+:8]);
  endfunction

  // Check the start flags and, for a sequence start, that no pass was counted
  function void expect_start(rtm_job job, bit sequence_start);
    expect_start_flags(job, sequence_start);
    if (sequence_start) begin
      rtm_report::check(env.sb.last_record[RTM_CMPL_PASSES_LSB+:32] == 0,
                        $sformatf("%s: no pass counted (CQ_PASSES 0x%08h)", job.describe(),
                                  env.sb.last_record[RTM_CMPL_PASSES_LSB+:32]));
    end else begin
      rtm_report::check(passes_at(1) > 0,
                        $sformatf("%s: flow solved at level 1 (CQ_PASSES 0x%08h)", job.describe(),
                                  env.sb.last_record[RTM_CMPL_PASSES_LSB+:32]));
    end
  endfunction

  // Run a job to a done record and check its start flags
  task run_expect(rtm_job job, bit sequence_start);
    run_job(job);
    expect_start(job, sequence_start);
  endtask
endclass

class rtm_test_seq_start extends rtm_test_record_base;
  localparam int Width = 64;
  localparam int Height = 48;
  localparam int Levels = 2;

  bit        watch_reads = 0;
  bit [31:0] watch_lo[$];
  bit [31:0] watch_hi[$];
  int        reads_inside = 0;
  int        reads_outside = 0;

  function new(rtm_env test_env);
    super.new(test_env);
    name = "seq_start";
  endfunction

  // Count AR requests inside and outside the watched address ranges
  task watch_ar();
    forever begin
      @(posedge env.sys.clk);
      if (watch_reads && env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1) begin
        bit hit = 0;
        foreach (watch_lo[i])
          if (env.axi_vif.araddr >= watch_lo[i] && env.axi_vif.araddr < watch_hi[i]) hit = 1;
        if (hit) reads_inside++;
        else reads_outside++;
      end
    end
  endtask

  // Build a record entry with one completed job and return it
  task establish(string label, int frame, output rtm_job job);
    job = frame_job(label, Width, Height, Levels, frame, 0);
    job.flags = 2'b1 << RTM_FLAG_SEQ_START;
    run_expect(job, 1);
  endtask

  virtual task run();
    rtm_job first, second, preloaded, forced, both, mismatched, good, victim, after;
    bit [31:0] status;
    bit [31:0] addr;
    longint deadline;

    busy_memory();
    fork
      watch_ar();
    join_none

    phase("first job after reset, no flags: PYR only");
    first = frame_job("first after reset", Width, Height, Levels, 0,
                      env.alloc(rtm_pyramid_bytes(Width, Height, Levels)));
    run_expect(first, 1);

    phase("next job names the pyramid just built: flow");
    second = frame_job("on the first pyramid", Width, Height, Levels, 1, first.pyr_base);
    run_expect(second, 0);

    phase("PREV_VALID with a preloaded pyramid right after a reset");
    env.reset_block(4);
    preloaded = frame_job("preloaded after reset", Width, Height, Levels, 2,
                          preloaded_pyramid(Width, Height, Levels, 1));
    preloaded.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    run_expect(preloaded, 0);

    phase("SEQ_START forces a sequence start although the record matches");
    forced = frame_job("forced start", Width, Height, Levels, 0, preloaded.pyr_base);
    forced.flags = 2'b1 << RTM_FLAG_SEQ_START;
    run_expect(forced, 1);

    phase("SEQ_START wins over PREV_VALID");
    both = frame_job("both flags", Width, Height, Levels, 1, forced.pyr_base);
    both.flags = (2'b1 << RTM_FLAG_SEQ_START) | (2'b1 << RTM_FLAG_PREV_VALID);
    run_expect(both, 1);

    phase("PREV_BASE of a valid pyramid that the record does not hold");
    mismatched = frame_job("mismatched base", Width, Height, Levels, 2,
                           preloaded_pyramid(Width, Height, Levels, 1));
    run_expect(mismatched, 1);

    phase("the record still holds the last pyramid built");
    good = frame_job("on the mismatched job's pyramid", Width, Height, Levels, 0,
                     mismatched.pyr_base);
    run_expect(good, 0);

    phase("abort during PYR clears the record");
    establish("before the abort", 1, good);
    victim = frame_job("aborted in PYR", 128, 96, Levels, 0, good.pyr_base);
    watch_lo = '{victim.in_base, victim.pyr_base};
    watch_hi = '{victim.in_base + victim.in_stride * 96,
                 victim.pyr_base + rtm_pyramid_bytes(128, 96, Levels)};
    reads_inside = 0;
    reads_outside = 0;
    watch_reads = 1;
    env.submit(victim);
    deadline = env.sb.now + 20000;
    while (reads_inside == 0 && env.sb.now < deadline) env.wait_cycles(1);
    env.wait_cycles($urandom_range(50, 300));
    rtm_report::check(reads_inside > 0 && reads_outside == 0,
                      $sformatf("abort lands in PYR: %0d reads of input or own pyramid, %0d others",
                                reads_inside, reads_outside));
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ABORT);
    deadline = env.sb.now + 20000;
    do begin
      env.read_status(status);
      if (status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY] && !status[RTM_STATUS_ABORTING])
        break;
    end while (env.sb.now < deadline);
    watch_reads = 0;
    env.expect_record(victim, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
    after = frame_job("after the abort", Width, Height, Levels, 2, good.pyr_base);
    run_expect(after, 1);

    phase("AXI read error during PYR clears the record");
    establish("before the read error", 1, good);
    victim = frame_job("read error in PYR", Width, Height, Levels, 2, good.pyr_base);
    addr = victim.in_base + victim.in_stride * (Height / 2);
    env.mem.err_rd_addr[addr] = 1;
    env.submit(victim);
    env.expect_record(victim, RTM_OUT_ERROR, RTM_ERR_AXI_READ, job_timeout);
    env.apb.read(RTM_REG_ERR_ADDR, status);
    rtm_report::check(status >= victim.in_base && status <= addr,
                      $sformatf("ERR_ADDR 0x%08h starts a burst of the input frame up to 0x%08h",
                                status, addr));
    env.mem.err_rd_addr.delete();
    env.apb.write(RTM_REG_IRQ_RAW, (32'd1 << RTM_IRQ_W) - 1);
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
    after = frame_job("after the read error", Width, Height, Levels, 0, good.pyr_base);
    run_expect(after, 1);

    phase("abort while idle clears the record");
    establish("before the idle abort", 1, good);
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ABORT);
    env.wait_cycles(50);
    env.read_status(status);
    rtm_report::check(!status[RTM_STATUS_BUSY] && status[RTM_STATUS_CQ_COUNT_LSB+:4] == 0,
                      $sformatf("no record from the idle abort (STATUS 0x%08h)", status));
    rtm_dpi_engine_reset();
    after = frame_job("after the idle abort", Width, Height, Levels, 2, good.pyr_base);
    run_expect(after, 1);

    phase("reset of the block clears the record");
    establish("before the reset", 1, good);
    env.reset_block(4);
    after = frame_job("after the reset", Width, Height, Levels, 2, good.pyr_base);
    run_expect(after, 1);

    phase("flow again on the pyramid built after the reset");
    second = frame_job("on the pyramid after the reset", Width, Height, Levels, 0, after.pyr_base);
    run_expect(second, 0);
  endtask
endclass
