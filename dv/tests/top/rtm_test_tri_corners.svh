// Early stop, abort and reset in three-frame mode

class rtm_test_tri_early_stop extends rtm_test_directed;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "tri_early_stop_first_pass";
  endfunction

  task run_thresh(string label, bit [15:0] thresh, int cap, bit stops);
    rtm_job job = tex_job(label, 64, 48, 2, cap, 1);
    job.thresh = thresh;
    run_job(job);
    for (int l = 1; l <= 2; l++) begin
      int expected = stops ? 1 : cap;
      rtm_report::check(early_mask()[l-1] == stops && passes_at(l) == expected,
                        $sformatf("%s: level %0d EARLY %0b after %0d passes (%0b after %0d expected)",
                                  job.describe(), l, early_mask()[l-1], passes_at(l), stops,
                                  expected));
    end
  endtask

  virtual task run();
    busy_memory();
    phase("three frames, THRESH 0 never stops");
    run_thresh("three frames, THRESH 0", 16'd0, 3, 0);
    phase("three frames, largest THRESH stops both levels after SOLVE0");
    run_thresh("three frames, THRESH 0xFFFF", 16'hFFFF, 3, 1);
    phase("three frames, largest THRESH with a cap of 1");
    run_thresh("three frames, THRESH 0xFFFF cap 1", 16'hFFFF, 1, 1);
    phase("three frames, largest THRESH with a cap of 2");
    run_thresh("three frames, THRESH 0xFFFF cap 2", 16'hFFFF, 2, 1);
  endtask
endclass

class rtm_test_tri_abort extends rtm_test_directed;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "tri_abort";
  endfunction

  virtual task run();
    rtm_job victim, dropped, after;
    bit [31:0] status;

    busy_memory();

    phase("three-frame job, aborted while the second warped frame is read");
    victim = tex_job("aborted in SOLVE0", 64, 48, 2, 3, 1);
    env.submit(victim);
    dropped = tex_job("dropped", 64, 48, 2, 1, 1);
    env.submit(dropped);
    wait_read_id(RTM_CH_RD2, 40000, "three-frame SOLVE0 started");
    wait_reads_in_flight($urandom_range(0, 200), 20000, "before the abort");
    abort_and_drain(victim, "abort in SOLVE0");
    env.wait_cycles(200);
    env.read_status(status);
    rtm_report::check_eq(status[RTM_STATUS_CQ_COUNT_LSB+:4], 0, "the dropped job left no record");

    phase("three-frame job, aborted in a SOLVE pass");
    victim = tex_job("aborted in SOLVE", 64, 48, 2, 4, 1);
    env.submit(victim);
    wait_read_id(RTM_CH_RD4, 60000, "SOLVE started");
    wait_reads_in_flight($urandom_range(0, 300), 20000, "before the second abort");
    abort_and_drain(victim, "abort in SOLVE");

    phase("a three-frame job completes after the aborts");
    after = tex_job("after the aborts", 64, 48, 2, 3, 1);
    run_job(after);
  endtask
endclass

class rtm_test_tri_reset_mid_pass extends rtm_test_directed;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "tri_reset_mid_pass";
  endfunction

  virtual task run();
    rtm_job victim, after, chained;

    busy_memory();

    phase("three-frame job, reset with reads of the second warped frame in flight");
    victim = tex_job("cut by reset", 64, 48, 2, 3, 1);
    env.submit(victim);
    wait_read_id(RTM_CH_RD2, 40000, "three-frame SOLVE0 started");
    wait_reads_in_flight($urandom_range(0, 200), 20000, "before the reset");
    reset_and_check("reset in SOLVE0");

    phase("a three-frame job completes after the reset");
    after = tex_job("after reset", 64, 48, 2, 3, 1);
    run_job(after);

    phase("reset again in a SOLVE pass");
    victim = tex_job("cut by reset in SOLVE", 64, 48, 2, 4, 1);
    env.submit(victim);
    wait_read_id(RTM_CH_RD4, 60000, "SOLVE started");
    wait_reads_in_flight($urandom_range(0, 300), 20000, "before the second reset");
    reset_and_check("reset in SOLVE");

    phase("two sequence starts rebuild the record, then a three-frame job runs on it");
    after = tex_job("after the second reset", 64, 48, 2, 2, 1);
    after.flags = 2'b1 << RTM_FLAG_SEQ_START;
    run_job(after);
    chained = tex_job("second pyramid", 64, 48, 2, 2, 1);
    chained.in_base = after.in_base;
    chained.flags = 2'b1 << RTM_FLAG_SEQ_START;
    run_job(chained);
    victim = tex_job("on the rebuilt record", 64, 48, 2, 2, 1);
    victim.flags = 0;
    victim.prev_base = chained.pyr_base;
    victim.prev2_base = after.pyr_base;
    run_job(victim);
    expect_start_flags(victim, 0);
  endtask
endclass
