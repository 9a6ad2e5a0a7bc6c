// AXI error responses on a read and on a write

class rtm_test_axi_error extends rtm_test;
  function new(rtm_env test_env);
    super.new(test_env);
    name = "axi_error";
  endfunction

  task expect_error(rtm_job job, int err_code, int channel, bit [31:0] addr);
    bit [31:0] status;
    rtm_job next;

    env.expect_record(job, RTM_OUT_ERROR, err_code, job_timeout);
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_HALTED] && !status[RTM_STATUS_BUSY],
                      $sformatf("%s: halted (STATUS 0x%08h)", job.name, status));
    env.apb.read_check(RTM_REG_ERR_STATUS,
                       (32'd1 << RTM_ERR_VALID_BIT) | (32'(channel) << RTM_ERR_CHANNEL_LSB) |
                           (32'd2 << RTM_ERR_RESP_LSB) | 32'(err_code),
                       {job.name, ": ERR_STATUS"}, 32'h8000_3FFF);
    env.apb.read_check(RTM_REG_ERR_ADDR, addr, {job.name, ": ERR_ADDR"});
    env.apb.read_check(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_ERROR, {job.name, ": IRQ_RAW.ERROR"},
                       32'd1 << RTM_IRQ_ERROR);

    // The next job waits until the error is cleared
    next = preloaded_job({job.name, " follower"}, 64, 48, 1, 3);
    env.submit(next);
    env.wait_cycles(300);
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_DQ_COUNT_LSB+:4] == 1 && status[RTM_STATUS_HALTED],
                      $sformatf("%s: follower held while halted (STATUS 0x%08h)", job.name, status));
    env.mem.err_rd_addr.delete();
    env.mem.err_wr_addr.delete();
    env.apb.write(RTM_REG_IRQ_RAW, 32'd1 << RTM_IRQ_ERROR);
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ERR_CLEAR);
    env.expect_record(next, RTM_OUT_DONE, RTM_ERR_NONE, job_timeout);
  endtask

  virtual task run();
    rtm_job job;
    bit [31:0] addr;

    busy_memory();

    phase("SLVERR on the first du read of the SOLVE pass");
    job = preloaded_job("read error", 64, 48, 1, 3);
    addr = job.work_base + rtm_work_du_offset(job.width, job.height, 1);
    env.mem.err_rd_addr[addr] = 1;
    env.submit(job);
    expect_error(job, RTM_ERR_AXI_READ, RTM_CH_RD4, addr);

    phase("SLVERR on the first output flow write");
    job = preloaded_job("write error", 64, 48, 1, 3);
    addr = job.flow_base;
    env.mem.err_wr_addr[addr] = 1;
    env.submit(job);
    expect_error(job, RTM_ERR_AXI_WRITE, RTM_CH_WR2, addr);
  endtask
endclass
