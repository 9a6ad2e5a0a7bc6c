// Testbench environment

class rtm_env;
  virtual rtm_sys_if sys;
  virtual rtm_apb_if apb_vif;
  virtual rtm_axi_if axi_vif;

  rtm_apb_agent      apb;
  rtm_axi_mem        mem;

  // One scoreboard per context; sb is context 0's
  rtm_scoreboard     sbs[2];
  rtm_scoreboard     sb;
  rtm_ctx_monitor    ctx_mon;
  rtm_chain_monitor  chain_mon;

  // SCHED.MODE as last written
  bit [1:0]          sched_mode = RTM_SCHED_EQUAL;

  // Build parameters of the design under test. stripe_w is the read width
  // above which a level is striped, pair_w the widest level of two chains.
  int                chains;
  int                pair_w;
  int                stripe_w;
  int                stages;
  int                line_w;
  int                chain_w;
  bit                spad_en;
  int                spad_kib;
  bit                post_en;
  bit                tri_en;

  string             cases_dir = "build/cases";
  bit [31:0]         next_free = 32'h0010_0000;
  bit [31:0]         next_tag = 32'h100;

  // Set while a record is read and popped, so monitors skip the CQ registers
  bit                popping = 0;

  function new(virtual rtm_sys_if sys_bus, virtual rtm_apb_if apb_bus, virtual rtm_axi_if axi_bus,
               int build_stages, int build_line_w, int build_chain_w, bit build_spad,
               int build_spad_kib, bit build_post, bit build_tri, int build_chains = 1);
    sys = sys_bus;
    apb_vif = apb_bus;
    axi_vif = axi_bus;
    stages = build_stages;
    line_w = build_line_w;
    chain_w = build_chain_w;
    spad_en = build_spad;
    spad_kib = build_spad_kib;
    post_en = build_post;
    tri_en = build_tri;
    chains = build_chains;
    rtm_build::set(build_chains, build_stages, build_chain_w);
    pair_w = rtm_build::pair_w();
    stripe_w = rtm_build::stripe_w();
    apb = new(apb_vif);
    mem = new(axi_vif);
    foreach (sbs[c]) begin
      sbs[c] = new(sys, axi_vif, mem, c);
      sbs[c].set_build(build_stages, build_line_w, build_chain_w, build_tri, build_post);
      sbs[c].set_spad(build_spad, build_spad_kib);
    end
    // Share one set of covergroups, because an instance that is never
    // sampled writes its own bins into the coverage file
    sbs[0].cov = new();
    sbs[1].cov = sbs[0].cov;
    sb = sbs[0];
    ctx_mon = new(sbs[0], sbs[1]);
    ctx_mon.sys = sys_bus;
    ctx_mon.post_en = build_post;
    ctx_mon.stages = build_stages;
    ctx_mon.line_w = build_line_w;
    ctx_mon.tri_en = build_tri;
    mem.observers.push_back(ctx_mon);
    chain_mon = new(sbs[0], sbs[1], sbs[0].cov);
    mem.observers.push_back(chain_mon);
    void'($value$plusargs("CASES=%s", cases_dir));
    rtm_dpi_build(stages, line_w, chain_w, int'(spad_en), spad_kib, int'(post_en), int'(tri_en));
    rtm_dpi_build_chains(chains);
    rtm_dpi_mem_clear();
  endfunction

  // Check BUILD_STAGES against the parameters of the testbench. It is read
  // after the test, because some tests read in the first cycle after reset.
  task check_build();
    bit [31:0] data;
    apb.read(RTM_REG_BUILD_STAGES, data);
    rtm_report::check(int'(data[15:8]) == chains && int'(data[7:0]) == stages &&
                      int'(data[31:16]) == chain_w,
                      $sformatf("BUILD_STAGES 0x%08h: CHAINS %0d, STAGES %0d, CHAIN_W %0d as built",
                                data, chains, stages, chain_w));
    if (chains == 2)
      rtm_report::note($sformatf("two chains: pair width %0d, levels wider than %0d are striped%s",
                                 pair_w, stripe_w, rtm_build::can_stripe() ? "" : " (this build cannot stripe)"));
  endtask

  task start();
    apb.idle();
    mem.set_reset(1);
    fork
      watch();
    join_none
  endtask

  // The memory, then both scoreboards, then the passes and preemptions on
  // the taps, at every edge
  task watch();
    forever begin
      @(posedge sys.clk);
      mem.step();
      foreach (sbs[c]) sbs[c].step();
      ctx_mon.sample_taps(sbs[0].now, int'(sched_mode));
      if (sys.rst_n === 1'b1) watch_aborts();
    end
  endtask

  // Cover every abort written through APB, by any test
  function void watch_aborts();
    bit [11:0] offset = apb_vif.paddr & ~RTM_PAGE_STRIDE;
    int ctx = int'(apb_vif.paddr[9]);
    if (apb_vif.psel !== 1'b1 || apb_vif.penable !== 1'b1 || apb_vif.pready !== 1'b1 ||
        apb_vif.pwrite !== 1'b1 || apb_vif.pslverr === 1'b1 || apb_vif.pstrb[0] !== 1'b1)
      return;
    if (offset == RTM_REG_CMD && apb_vif.pwdata[RTM_CMD_ABORT]) begin
      sb.cov.sample_abort(0, sbs[ctx].is_preempted());
      ctx_mon.note_abort(ctx, sbs[0].now);
    end
    if (offset == RTM_REG_GCMD && apb_vif.pwdata[RTM_GCMD_ABORT]) begin
      sb.cov.sample_abort(1, sbs[0].is_preempted() || sbs[1].is_preempted());
      foreach (sbs[c]) ctx_mon.note_abort(c, sbs[0].now);
    end
  endfunction

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge sys.clk);
  endtask

  // Hold the block, and the memory model unless told otherwise, in reset
  task reset_block(int unsigned cycles = 8, bit with_memory = 1);
    sys.rst_n <= 1'b0;
    if (with_memory) mem.set_reset(1);
    apb.idle();
    @(posedge sys.clk);
    foreach (sbs[c]) sbs[c].on_reset();
    sched_mode = RTM_SCHED_EQUAL;
    wait_cycles(cycles);
    mem.set_reset(0);
    sys.rst_n <= 1'b1;
  endtask

  // Buffers start at a random 32-byte offset into a fresh 4 KiB page
  function bit [31:0] alloc(int unsigned bytes);
    bit [31:0] base = next_free + 32 * $urandom_range(0, 127);
    next_free = (base + bytes + 32'h1FFF) & ~32'hFFF;
    return base;
  endfunction

  function bit [31:0] new_tag();
    next_tag++;
    return next_tag;
  endfunction

  // Test frames written by the case generator
  function string case_path(int width, int height, int frame);
    return $sformatf("%s/tex_%0dx%0d_f%0d.raw", cases_dir, width, height, frame);
  endfunction

  function void load_frame(int width, int height, int frame, bit [31:0] base, bit [31:0] stride);
    int status = rtm_dpi_case_frame(case_path(width, height, frame), base, stride, width, height);
    rtm_report::check(status == 0, $sformatf("load %s at 0x%08h (status %0d)",
                                             case_path(width, height, frame), base, status));
  endfunction

  function void preload_pyramid(bit [31:0] level0_base, bit [31:0] stride, int width, int height,
                                int levels, bit [31:0] pyr_base);
    int status = rtm_dpi_case_pyramid(level0_base, stride, width, height, levels, pyr_base);
    rtm_report::check(status == 0, $sformatf("preload %0d-level pyramid of %0dx%0d at 0x%08h (status %0d)",
                                             levels, width, height, pyr_base, status));
  endfunction

  // A job with fresh buffers for one input frame
  function rtm_job new_job(string name, int width, int height, int levels, bit [31:0] in_base,
                           bit [31:0] in_stride, bit [31:0] prev_base);
    rtm_job job = new(name);
    int width1 = rtm_level_width(width, 1);
    int height1 = rtm_level_height(height, 1);
    job.tag = new_tag();
    job.width = width;
    job.height = height;
    job.levels = levels;
    job.in_base = in_base;
    job.in_stride = in_stride;
    job.prev_base = prev_base;
    job.prev2_base = 0;
    job.pyr_base = alloc(rtm_pyramid_bytes(width, height, levels));
    job.work_base = alloc(rtm_work_bytes(width, height, levels));
    job.flow_stride = rtm_flow_stride(width1) + 32 * $urandom_range(0, 2);
    job.flow_base = alloc(job.flow_stride * height1);
    job.conf_stride = rtm_round_up32(width1) + 32 * $urandom_range(0, 2);
    job.conf_base = alloc(job.conf_stride * height1);
    job.caps = '{8'd1, 8'd1, 8'd1, 8'd1};
    return job;
  endfunction

  // A frame in memory with a random padded stride
  function void place_frame(int width, int height, int frame, output bit [31:0] base,
                            output bit [31:0] stride);
    stride = rtm_luma_stride(width) + 32 * $urandom_range(0, 2);
    base = alloc(stride * height);
    load_frame(width, height, frame, base, stride);
  endfunction

  // Register of a context's page; the global registers read the same from both
  static function bit [11:0] page(int ctx, bit [11:0] offset);
    return offset + 12'(ctx) * RTM_PAGE_STRIDE;
  endfunction

  task submit(rtm_job job, bit expect_err = 0, int ctx = 0);
    job.write_registers(apb, ctx);
    push(job, expect_err, ctx);
  endtask

  task push(rtm_job job, bit expect_err = 0, int ctx = 0);
    apb.write(page(ctx, RTM_REG_CMD), 32'd1 << RTM_CMD_PUSH, 4'hF, expect_err);
    if (!expect_err) sbs[ctx].pushed(job);
    if (expect_err)
      rtm_report::note($sformatf("pushed %s to context %0d, refusal expected", job.describe(), ctx));
    else rtm_report::note($sformatf("pushed %s to context %0d", job.describe(), ctx));
  endtask

  task read_status(output bit [31:0] status, input int ctx = 0);
    apb.read(page(ctx, RTM_REG_STATUS), status);
  endtask

  task read_gstatus(output bit [31:0] status);
    apb.read(RTM_REG_GSTATUS, status);
  endtask

  // Write SCHED.MODE; the engine takes it at its next pass boundary
  task write_sched(bit [1:0] mode);
    bit expect_err = mode == 2'd3;
    apb.write(RTM_REG_SCHED, 32'(mode) << RTM_SCHED_MODE_LSB, 4'hF, expect_err);
    if (!expect_err) sched_mode = mode;
    rtm_report::note($sformatf("SCHED.MODE %0d written%s", mode, expect_err ? ", refusal expected" : ""));
  endtask

  // CMD.ABORT of one context; its queue is emptied
  task abort(int ctx);
    bit preempted = sbs[ctx].is_preempted();
    apb.write(page(ctx, RTM_REG_CMD), 32'd1 << RTM_CMD_ABORT);
    sbs[ctx].drop_pending();
    rtm_report::note($sformatf("CMD.ABORT of context %0d%s", ctx,
                               preempted ? ", whose job is preempted" : ""));
  endtask

  // GCMD.ABORT: both contexts at once
  task global_abort();
    apb.write(RTM_REG_GCMD, 32'd1 << RTM_GCMD_ABORT);
    foreach (sbs[c]) sbs[c].drop_pending();
    rtm_report::note("GCMD.ABORT");
  endtask

  // Poll GSTATUS until the block is drained
  task wait_gdrained(int unsigned timeout, string what);
    bit [31:0] status;
    longint deadline = sb.now + timeout;
    do begin
      read_gstatus(status);
      if (status[RTM_GSTATUS_DRAINED]) break;
      wait_cycles(16);
    end while (sb.now < deadline);
    rtm_report::check(status[RTM_GSTATUS_DRAINED] && mem.outstanding() == 0,
                      $sformatf("%s: GSTATUS.DRAINED within %0d cycles (GSTATUS 0x%08h, %0d bursts at the memory)",
                                what, timeout, status, mem.outstanding()));
  endtask

  // irq[ctx] follows the OR of the page's IRQ_STATUS one cycle later; call
  // when nothing of the context changes
  task check_irq(int ctx, string what);
    bit [31:0] irq_status;
    bit [1:0] pins;
    apb.read(page(ctx, RTM_REG_IRQ_STATUS), irq_status);
    wait_cycles(2);
    pins = sys.irq;
    rtm_report::check(pins[ctx] === (irq_status != 0),
                      $sformatf("%s: irq[%0d] %b with IRQ_STATUS 0x%02h of context %0d", what, ctx,
                                pins[ctx], irq_status, ctx));
  endtask

  // Poll STATUS until the completion queue holds count records
  task wait_records(int count, int unsigned timeout, string what, int ctx = 0);
    bit [31:0] status;
    longint deadline = sb.now + timeout;
    do begin
      read_status(status, ctx);
      if (int'(status[RTM_STATUS_CQ_COUNT_LSB+:4]) >= count) break;
      wait_cycles(16);
    end while (sb.now < deadline);
    rtm_report::check(int'(status[RTM_STATUS_CQ_COUNT_LSB+:4]) >= count,
                      $sformatf("%s: %0d completion records within %0d cycles (have %0d)", what,
                                count, timeout, status[RTM_STATUS_CQ_COUNT_LSB+:4]));
  endtask

  // Read the head record through CQ_*, compare with the tap, and pop it
  task pop_record(output bit [RTM_CMPL_W-1:0] record, input int ctx = 0);
    bit [31:0] word;
    bit [RTM_CMPL_W-1:0] expected;
    rtm_job job;
    popping = 1;
    for (int i = 0; i < RTM_CMPL_W / 32; i++) begin
      apb.read(page(ctx, 12'(RTM_REG_CQ_TAG + 4 * i)), word);
      record[32*i+:32] = word;
    end
    if (sbs[ctx].records.size() == 0) begin
      rtm_report::fail($sformatf("CQ registers of context %0d show tag 0x%0h but no record was pushed",
                                 ctx, record[31:0]));
    end else begin
      expected = sbs[ctx].records.pop_front();
      job = sbs[ctx].record_jobs.pop_front();
      rtm_report::check(record === expected,
                        $sformatf("CQ registers of context %0d for %s show the record pushed by the engine",
                                  ctx, job.describe()));
    end
    apb.write(page(ctx, RTM_REG_CMD), 32'd1 << RTM_CMD_POP);
    popping = 0;
  endtask

  // Wait for one record, pop it and check its outcome and error code
  task expect_record(rtm_job job, int outcome, int err_code, int unsigned timeout, int ctx = 0);
    bit [RTM_CMPL_W-1:0] record;
    wait_records(1, timeout, job.describe(), ctx);
    pop_record(record, ctx);
    rtm_report::check_eq(record[RTM_CMPL_TAG_LSB+:32], job.tag, {job.describe(), " record tag"});
    rtm_report::check_eq(rtm_scoreboard::outcome_of(record), outcome,
                         {job.describe(), " outcome"});
    rtm_report::check_eq(rtm_scoreboard::err_code_of(record), err_code,
                         {job.describe(), " error code"});
  endtask
endclass
