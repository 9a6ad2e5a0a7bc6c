// One small flow job for the gate-level netlist

class rtm_test_gls extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "gls_one_job";
  endfunction

  virtual task run();
    rtm_job job;

    phase("64x48, one level, one pass on a preloaded previous pyramid");
    env.reset_block(4);
    job = preloaded_job("flow 64x48", 64, 48, 1, 1);
    run_job(job);
    expect_start_flags(job, 0);
  endtask
endclass
