// Reset of the block and the memory with reads in flight

class rtm_test_reset_mid_pass extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "reset_mid_pass";
  endfunction

  virtual task run();
    rtm_job victim;
    rtm_job after;
    rtm_job chained;
    bit [31:0] data;
    bit slverr;

    busy_memory();

    phase("start a job and wait for reads in flight");
    victim = preloaded_job("cut by reset", 64, 48, 1, 3);
    env.submit(victim);
    wait_reads_in_flight($urandom_range(300, 1500), 20000, "before the reset");

    phase("reset the block and the memory together");
    env.reset_block(6);

    // Access in the first cycle after reset
    env.apb.setup(1'b0, RTM_REG_STATUS, 0, 4'h0);
    @(posedge env.sys.clk);
    env.apb.finish(data, slverr);
    rtm_report::check(!slverr && data[RTM_STATUS_BUSY] == 0 &&
                      data[RTM_STATUS_DQ_COUNT_LSB+:4] == 0 && data[RTM_STATUS_CQ_COUNT_LSB+:4] == 0,
                      $sformatf("STATUS in the first cycle after reset: 0x%08h, PSLVERR %0b",
                                data, slverr));
    env.apb.read_check(RTM_REG_IRQ_RAW, 0, "IRQ_RAW after reset");
    env.apb.read_check(RTM_REG_CQ_TAG, 0, "no completion record after reset");

    phase("a new job completes after the reset");
    after = preloaded_job("after reset", 64, 48, 1, 3);
    run_job(after);

    phase("a job on the pyramid built after the reset");
    chained = preloaded_job("chained", 64, 48, 1, 3, 2);
    chained.prev_base = after.pyr_base;
    chained.flags = 0;
    run_job(chained);
  endtask
endclass
