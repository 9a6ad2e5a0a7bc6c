// Steps shared by the directed corner-case tests

class rtm_test_directed extends rtm_test_record_base;
  typedef struct {
    longint    cycle;
    bit        write;
    bit [4:0]  id;
    bit [31:0] addr;
    int        beats;
  } request_t;

  request_t requests[$];
  bit       logging = 0;
  bit       watching = 0;

  function new(rtm_env test_env);
    super.new(test_env);
  endfunction

  // Log every AR and AW handshake while logging is set
  task watch_requests();
    forever begin
      @(posedge env.sys.clk);
      if (!logging || env.sys.rst_n !== 1'b1) continue;
      if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1)
        requests.push_back('{env.sb.now, 1'b0, env.axi_vif.arid, env.axi_vif.araddr,
                             int'(env.axi_vif.arlen) + 1});
      if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1)
        requests.push_back('{env.sb.now, 1'b1, env.axi_vif.awid, env.axi_vif.awaddr,
                             int'(env.axi_vif.awlen) + 1});
    end
  endtask

  function void start_logging();
    if (!watching) begin
      fork
        watch_requests();
      join_none
      watching = 1;
    end
    requests.delete();
    logging = 1;
  endfunction

  // Count the logged requests that overlap [low, high)
  function int requests_in(bit [31:0] low, bit [31:0] high, bit write);
    int count = 0;
    foreach (requests[i]) begin
      longint first = longint'(requests[i].addr);
      longint last = first + 32 * requests[i].beats;
      if (requests[i].write == write && first < longint'(high) && last > longint'(low)) count++;
    end
    return count;
  endfunction

  // Work-buffer planes of one level
  function bit [31:0] work_grad(rtm_job job, int level);
    return job.work_base + rtm_work_grad_offset(job.width, job.height, level);
  endfunction

  function bit [31:0] work_du(rtm_job job, int level);
    return job.work_base + rtm_work_du_offset(job.width, job.height, level);
  endfunction

  function bit [31:0] work_du2(rtm_job job, int level);
    return work_du(job, level) + rtm_level_height(job.height, level) *
        rtm_flow_stride(rtm_level_width(job.width, level));
  endfunction

  function bit [31:0] work_end(rtm_job job, int level);
    return work_du2(job, level) + rtm_level_height(job.height, level) *
        rtm_flow_stride(rtm_level_width(job.width, level));
  endfunction

  // Frames of the directed case generator
  function string directed_path(string kind, int width, int height, int frame);
    return $sformatf("%s/%s_%0dx%0d_f%0d.raw", env.cases_dir, kind, width, height, frame);
  endfunction

  function void place_case(string kind, int width, int height, int frame, output bit [31:0] base,
                           output bit [31:0] stride);
    int status;
    stride = rtm_luma_stride(width) + 32 * $urandom_range(0, 2);
    base = env.alloc(stride * height);
    status = rtm_dpi_case_frame(directed_path(kind, width, height, frame), base, stride, width,
                                height);
    rtm_report::check(status == 0, $sformatf("load %s at 0x%08h (status %0d)",
                                             directed_path(kind, width, height, frame), base,
                                             status));
  endfunction

  function bit [31:0] case_pyramid(string kind, int width, int height, int levels, int frame);
    bit [31:0] in_base, in_stride, pyr_base;
    place_case(kind, width, height, frame, in_base, in_stride);
    pyr_base = env.alloc(rtm_pyramid_bytes(width, height, levels));
    env.preload_pyramid(in_base, in_stride, width, height, levels, pyr_base);
    return pyr_base;
  endfunction

  // A job on frame `frame` of a sequence, with the earlier frames preloaded as pyramids
  function rtm_job case_job(string label, string kind, int width, int height, int levels, int cap,
                            bit three_frame = 0, int frame = -1);
    bit [31:0] in_base, in_stride, prev_pyr, prev2_pyr;
    rtm_job job;
    if (frame < 0) frame = three_frame ? 2 : 1;
    if (three_frame) prev2_pyr = case_pyramid(kind, width, height, levels, frame - 2);
    prev_pyr = case_pyramid(kind, width, height, levels, frame - 1);
    place_case(kind, width, height, frame, in_base, in_stride);
    job = env.new_job(label, width, height, levels, in_base, in_stride, prev_pyr);
    job.flags = 2'b1 << RTM_FLAG_PREV_VALID;
    job.three_frame = three_frame;
    if (three_frame) job.prev2_base = prev2_pyr;
    for (int l = 0; l < 4; l++) job.caps[l] = 8'(cap);
    return job;
  endfunction

  // The same on the frames of the shared case generator
  function rtm_job tex_job(string label, int width, int height, int levels, int cap,
                           bit three_frame = 0);
    rtm_job job = preloaded_job(label, width, height, levels, cap, three_frame ? 2 : 1);
    if (three_frame) begin
      bit [31:0] in_base, in_stride;
      env.place_frame(width, height, 0, in_base, in_stride);
      job.prev2_base = env.alloc(rtm_pyramid_bytes(width, height, levels));
      env.preload_pyramid(in_base, in_stride, width, height, levels, job.prev2_base);
      job.three_frame = 1;
    end
    return job;
  endfunction

  // Fields of the last record
  function bit [31:0] last_status();
    return env.sb.last_record[RTM_CMPL_STATUS_LSB+:32];
  endfunction

  function longint last_cycles();
    return longint'(env.sb.last_record[RTM_CMPL_CYCLES_LSB+:32]);
  endfunction

  function longint last_clamped();
    return longint'(env.sb.last_record[RTM_CMPL_CLAMPED_LSB+:32]);
  endfunction

  function int early_mask();
    return int'(last_status()[RTM_CQS_EARLY_LSB+:4]);
  endfunction

  // One 32-bit word of memory as the testbench holds it
  function bit [31:0] mem_word(bit [31:0] addr);
    bit [255:0] beat;
    rtm_dpi_mem_read_beat(addr & ~32'd31, beat);
    return beat[8*addr[4:0]+:32];
  endfunction

  // Largest |u| and |v| of a flow plane, in 2^-6 pixel of its level
  function void flow_extent(bit [31:0] base, bit [31:0] stride, int width, int height,
                            output int max_u, output int max_v);
    max_u = 0;
    max_v = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        bit [31:0] word = mem_word(base + y * stride + 4 * x);
        int u = int'($signed(word[15:0]));
        int v = int'($signed(word[31:16]));
        if (u < 0) u = -u;
        if (v < 0) v = -v;
        if (u > max_u) max_u = u;
        if (v > max_v) max_v = v;
      end
    end
  endfunction

  // Nominal pass lengths of the deadline rule
  function longint iterate_nominal(int width, int height);
    return longint'(width) * height + rtm_plan::row_cost(height) + env.stages * (width + 21) +
        1024;
  endfunction

  function longint copy_nominal(int width, int height);
    return longint'(width) * height + rtm_plan::row_cost(height) + 1024;
  endfunction

  function int stripe_core();
    return env.stripe_w - 2 * env.stages;
  endfunction

  function bit striped_level(rtm_job job, int level);
    return rtm_level_width(job.width, level) > env.stripe_w;
  endfunction

  // Every stripe of a one-chain striped SOLVE pays the fill of a pass
  function longint striped_solve_nominal(int width, int height);
    longint length = 0;
    for (int low = 0; low < width; low += stripe_core()) begin
      int high = (low + stripe_core() < width) ? low + stripe_core() : width;
      int read_low = (low - env.stages > 0) ? low - env.stages : 0;
      int read_high = (high + env.stages < width) ? high + env.stages : width;
      length += iterate_nominal(read_high - read_low, height);
    end
    return length;
  endfunction

  // Cycles past the budget that the deadline bound allows
  function longint overrun_limit(rtm_job job);
    rtm_plan plan = new(env.stages, job, env.chain_w);
    return plan.overrun_limit();
  endfunction

  // Nominal length of every pass a level runs to its cap, without early stop
  function longint level_nominal(rtm_job job, int level);
    rtm_plan plan = new(env.stages, job, env.chain_w);
    int cap = job.caps[level-1];
    if (cap == 0) return plan.nominal(RTM_PASS_ZERO, level);
    if (plan.striped(level))
      return plan.nominal(RTM_PASS_GRAD, level) + cap * plan.nominal(RTM_PASS_SOLVE, level) +
          plan.nominal(RTM_PASS_PROP, level);
    if (cap == 1) return plan.nominal(RTM_PASS_SOLVE0, level) + plan.nominal(RTM_PASS_PROP, level);
    return plan.nominal(RTM_PASS_SOLVE0, level) + (cap - 2) * plan.nominal(RTM_PASS_SOLVE, level) +
        plan.nominal(RTM_PASS_FINAL, level);
  endfunction

  function longint pyr_nominal(rtm_job job);
    return rtm_plan::pyr_nominal(job.width, job.height);
  endfunction

  // Wait for an AR of one ID, so that a pass of the expected kind runs
  task wait_read_id(int id, int unsigned timeout, string what);
    longint deadline = env.sb.now + timeout;
    bit seen = 0;
    while (!seen && env.sb.now < deadline) begin
      @(posedge env.sys.clk);
      seen = env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1 &&
          env.axi_vif.arid == 5'(id);
    end
    rtm_report::check(seen, $sformatf("%s: AR on ID %0d within %0d cycles", what, id, timeout));
  endtask

  // Abort the running job and wait until the engine is drained and idle
  task abort_and_drain(rtm_job victim, string what);
    bit [31:0] status;
    longint deadline;
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_ABORT);
    deadline = env.sb.now + 40000;
    do begin
      env.read_status(status);
      if (status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY] && !status[RTM_STATUS_ABORTING])
        break;
    end while (env.sb.now < deadline);
    rtm_report::check(status[RTM_STATUS_DRAINED] && !status[RTM_STATUS_BUSY] &&
                      !status[RTM_STATUS_ABORTING],
                      $sformatf("%s: drained and idle after the abort (STATUS 0x%08h)", what,
                                status));
    rtm_report::check(env.mem.outstanding() == 0,
                      $sformatf("%s: nothing outstanding at the memory (%0d)", what,
                                env.mem.outstanding()));
    env.sb.drop_pending();
    env.expect_record(victim, RTM_OUT_ABORTED, RTM_ERR_NONE, 1000);
  endtask

  // Reset the block and the memory, then check that nothing survived
  task reset_and_check(string what);
    bit [31:0] data;
    env.reset_block(6);
    env.read_status(data);
    rtm_report::check(data[RTM_STATUS_BUSY] == 0 && data[RTM_STATUS_DQ_COUNT_LSB+:4] == 0 &&
                      data[RTM_STATUS_CQ_COUNT_LSB+:4] == 0,
                      $sformatf("%s: STATUS after reset 0x%08h", what, data));
    env.apb.read_check(RTM_REG_CQ_TAG, 0, {what, ": no completion record after reset"});
  endtask
endclass
