// Every setting rewritten between two pushes while the first job runs

class rtm_test_rewrite extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "rewrite_between_pushes";
  endfunction

  // Legal but unusual coefficients and attributes
  function void randomize_settings(rtm_job job);
    job.k2 = 8'($urandom_range(0, 30));
    job.k1 = 8'($urandom_range(40, 80));
    job.k0 = 9'(256 - 2 * job.k1 - 2 * job.k2);
    job.p1 = 16'($urandom_range(2000, 5000));
    job.p0 = 16'(16384 - 2 * job.p1);
    job.d1 = 16'($urandom_range(4000, 9000));
    job.alpha2 = 16'($urandom_range(200, 3000));
    job.gain = 16'($urandom_range(256, 4096));
    job.attr = {1'b0, 3'($urandom()), 4'($urandom()), 1'b0, 3'($urandom()), 4'($urandom())};
    job.thresh = 0;
    job.budget = 0;
  endfunction

  virtual task run();
    rtm_job first;
    rtm_job second;
    longint deadline;

    busy_memory();

    phase("push job A");
    first = preloaded_job("A", 64, 48, 1, 3);
    randomize_settings(first);
    env.submit(first);

    phase("wait until A runs, then rewrite every setting and push B");
    deadline = env.sb.now + 5000;
    while (env.sb.running.size() == 0 && env.sb.now < deadline) env.wait_cycles(1);
    rtm_report::check(env.sb.running.size() == 1, "job A taken by the engine");
    second = preloaded_job("B", 66, 34, 1, 1, 2);
    randomize_settings(second);
    second.write_registers(env.apb);
    rtm_report::check(env.sb.running.size() == 1 && env.sb.jobs_checked == 0,
                      "every setting rewritten while A runs");
    env.push(second);

    phase("both jobs complete against their own settings");
    env.expect_record(first, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    env.expect_record(second, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);

    phase("a third job with the reset-value coefficients");
    begin
      rtm_job third = preloaded_job("C", 64, 48, 1, 1, 1);
      run_job(third);
    end
  endtask
endclass
