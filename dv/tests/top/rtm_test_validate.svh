// Descriptor validation errors and the halt until ERR_CLEAR

class rtm_test_validate extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "validate";
  endfunction

  // A full job that passes every check, to be broken in one field
  function rtm_job good_job(string label);
    return preloaded_job(label, 64, 48, 2, 1);
  endfunction

  task check_error(rtm_job job, int err_code);
    bit [31:0] status;
    bit [31:0] err_status;
    rtm_job next;

    phase($sformatf("error 0x%02h from %s", err_code, job.name));
    env.submit(job);
    env.expect_record(job, RTM_OUT_ERROR, err_code, 4000);
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_HALTED] && !status[RTM_STATUS_BUSY],
                      $sformatf("%s: halted (STATUS 0x%08h)", job.name, status));
    env.apb.read(RTM_REG_ERR_STATUS, err_status);
    rtm_report::check(err_status == ((32'd1 << RTM_ERR_VALID_BIT) | 32'(err_code)),
                      $sformatf("%s: ERR_STATUS 0x%08h holds the code, no channel or response",
                                job.name, err_status));
    env.apb.read_check(RTM_REG_ERR_ADDR, 0, {job.name, ": ERR_ADDR zero for a descriptor error"});
    env.apb.read_check(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_ERROR, {job.name, ": IRQ_RAW.ERROR"},
                       32'd1 << RTM_IRQ_ERROR);

    // A valid job waits in the queue until the error is cleared
    next = pyramid_job({job.name, " follower"}, 32, 32, 1);
    env.submit(next);
    env.wait_cycles(300);
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_DQ_COUNT_LSB+:4] == 1 && status[RTM_STATUS_HALTED] &&
                      status[RTM_STATUS_CQ_COUNT_LSB+:4] == 0,
                      $sformatf("%s: follower held while halted (STATUS 0x%08h)", job.name, status));
    env.apb.write(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_ERROR);
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
    env.apb.read_check(RTM_REG_ERR_STATUS, 0, {job.name, ": ERR_STATUS cleared"});
    env.expect_record(next, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
    env.read_status(status);
    rtm_report::check(!status[RTM_STATUS_HALTED],
                      $sformatf("%s: running again after ERR_CLEAR (STATUS 0x%08h)", job.name,
                                status));
  endtask

  virtual task run();
    rtm_job job;
    int max_cap = 512 / env.stages;

    busy_memory();

    job = good_job("width zero");
    job.width = 0;
    check_error(job, RTM_ERR_SIZE);

    job = good_job("height zero");
    job.height = 0;
    check_error(job, RTM_ERR_SIZE);

    job = good_job("width over twice the line");
    job.width = 2 * env.line_w + 2;
    check_error(job, RTM_ERR_SIZE);

    job = good_job("level below four pixels");
    job.width = 12;
    job.height = 12;
    job.levels = 3;
    check_error(job, RTM_ERR_SIZE);

    job = good_job("zero levels");
    job.levels = 0;
    check_error(job, RTM_ERR_LEVELS);

    job = good_job("five levels");
    job.levels = 5;
    check_error(job, RTM_ERR_LEVELS);

    job = good_job("input base misaligned");
    job.in_base += 16;
    check_error(job, RTM_ERR_ALIGN);

    job = good_job("flow stride short");
    job.flow_stride = rtm_flow_stride(rtm_level_width(job.width, 1)) - 32;
    check_error(job, RTM_ERR_ALIGN);

    job = good_job("input stride not a multiple of 32");
    job.in_stride += 8;
    check_error(job, RTM_ERR_ALIGN);

    job = good_job("cap over the iteration limit");
    job.caps[1] = 8'(max_cap + 1);
    check_error(job, RTM_ERR_CAP);

    if (!env.tri_en) begin
      job = good_job("three frames without the option");
      job.three_frame = 1;
      check_error(job, RTM_ERR_MODE);
    end else begin
      rtm_report::note("validate: MODE error not reachable, this build has the three-frame option");
    end

    job = good_job("kernel sum");
    job.k0 = job.k0 + 1;
    check_error(job, RTM_ERR_KERNEL);

    job = good_job("prefilter sum");
    job.p1 = job.p1 - 1;
    check_error(job, RTM_ERR_KERNEL);

    job = good_job("alpha zero");
    job.alpha2 = 0;
    check_error(job, RTM_ERR_ALPHA);

    job = good_job("first failure wins");
    job.width = 0;
    job.alpha2 = 0;
    job.levels = 0;
    check_error(job, RTM_ERR_SIZE);
  endtask
endclass
