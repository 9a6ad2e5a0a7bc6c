// Register reset values, access types and bus errors

class rtm_test_regs extends rtm_test;
  typedef enum {
    RO,
    RW,
    W1C,
    WO
  } access_e;

  typedef struct {
    bit [11:0] addr;
    string     label;
    access_e   access;
    bit [31:0] reset;
    bit [31:0] mask;
  } reg_t;

  reg_t regs[$];

  function new(rtm_env test_env);
    super.new(test_env);
    name = "regs";
  endfunction

  function void add(bit [11:0] addr, string label, access_e access, bit [31:0] reset,
                    bit [31:0] mask);
    reg_t entry;
    entry.addr = addr;
    entry.label = label;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    regs.push_back(entry);
  endfunction

  // Register map with reset values and implemented bits
  function void build_map();
    bit [31:0] build_stages = {16'(env.chain_w), 8'(env.chains), 8'(env.stages)};
    bit [31:0] build_lines = {16'(2 * env.line_w), 16'(env.line_w)};
    bit [31:0] build_options = {29'd0, env.tri_en, env.post_en, env.spad_en};
    bit [31:0] irq_mask = (32'd1 << RTM_IRQ_W) - 1;
    add(RTM_REG_ID, "ID", RO, RTM_ID_VALUE, '1);
    add(RTM_REG_BUILD_STAGES, "BUILD_STAGES", RO, build_stages, '1);
    add(RTM_REG_BUILD_LINES, "BUILD_LINES", RO, build_lines, '1);
    add(RTM_REG_BUILD_OPTIONS, "BUILD_OPTIONS", RO, build_options, '1);
    add(RTM_REG_CMD, "CMD", WO, 0, '1);
    add(RTM_REG_STATUS, "STATUS", RO, 32'd1 << RTM_STATUS_DRAINED, '1);
    add(RTM_REG_STICKY, "STICKY", W1C, 0, 32'h3);
    add(RTM_REG_IRQ_RAW, "IRQ_RAW", W1C, 0, irq_mask);
    add(RTM_REG_IRQ_EN, "IRQ_EN", RW, 0, irq_mask);
    add(RTM_REG_IRQ_STATUS, "IRQ_STATUS", RO, 0, irq_mask);
    add(RTM_REG_ERR_STATUS, "ERR_STATUS", RO, 0, '1);
    add(RTM_REG_ERR_ADDR, "ERR_ADDR", RO, 0, '1);
    add(RTM_REG_DESC_TAG, "DESC_TAG", RW, 0, '1);
    add(RTM_REG_DESC_FLAGS, "DESC_FLAGS", RW, 0, 32'h3);
    add(RTM_REG_IN_BASE, "IN_BASE", RW, 0, '1);
    add(RTM_REG_IN_STRIDE, "IN_STRIDE", RW, 0, '1);
    add(RTM_REG_PYR_BASE, "PYR_BASE", RW, 0, '1);
    add(RTM_REG_PREV_BASE, "PREV_BASE", RW, 0, '1);
    add(RTM_REG_PREV2_BASE, "PREV2_BASE", RW, 0, '1);
    add(RTM_REG_WORK_BASE, "WORK_BASE", RW, 0, '1);
    add(RTM_REG_FLOW_BASE, "FLOW_BASE", RW, 0, '1);
    add(RTM_REG_FLOW_STRIDE, "FLOW_STRIDE", RW, 0, '1);
    add(RTM_REG_CONF_BASE, "CONF_BASE", RW, 0, '1);
    add(RTM_REG_CONF_STRIDE, "CONF_STRIDE", RW, 0, '1);
    add(RTM_REG_SIZE, "SIZE", RW, RTM_RST_SIZE, 32'h0FFF_0FFF);
    add(RTM_REG_MODE, "MODE", RW, RTM_RST_MODE, (32'd1 << RTM_MODE_TRI_BIT) | 32'h7);
    add(RTM_REG_CAPS, "CAPS", RW, RTM_RST_CAPS, '1);
    add(RTM_REG_THRESH, "THRESH", RW, 0, 32'hFFFF);
    add(RTM_REG_BUDGET, "BUDGET", RW, 0, '1);
    add(RTM_REG_ALPHA2, "ALPHA2", RW, RTM_RST_ALPHA2, 32'hFFFF);
    add(RTM_REG_PYR_KERNEL, "PYR_KERNEL", RW, RTM_RST_PYR_KERNEL, 32'hFFFF_01FF);
    add(RTM_REG_PREFILTER, "PREFILTER", RW, RTM_RST_PREFILTER, '1);
    add(RTM_REG_DERIV, "DERIV", RW, RTM_RST_DERIV, 32'hFFFF);
    add(RTM_REG_CONF_MAP, "CONF_MAP", RW, RTM_RST_CONF_MAP, 32'hFFFF);
    add(RTM_REG_AXI_ATTR, "AXI_ATTR", RW, RTM_RST_AXI_ATTR, 32'h7F7F);
    add(RTM_REG_CQ_TAG, "CQ_TAG", RO, 0, '1);
    add(RTM_REG_CQ_STATUS, "CQ_STATUS", RO, 0, '1);
    add(RTM_REG_CQ_PASSES, "CQ_PASSES", RO, 0, '1);
    add(RTM_REG_CQ_CYCLES, "CQ_CYCLES", RO, 0, '1);
    add(RTM_REG_CQ_RD_BYTES, "CQ_RD_BYTES", RO, 0, '1);
    add(RTM_REG_CQ_WR_BYTES, "CQ_WR_BYTES", RO, 0, '1);
    add(RTM_REG_CQ_CLAMPED, "CQ_CLAMPED", RO, 0, '1);
  endfunction

  function bit mapped(bit [11:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return 1;
    return 0;
  endfunction

  // Every register at its reset value
  task check_reset_values(string when);
    foreach (regs[i]) begin
      env.apb.read_check(regs[i].addr, regs[i].reset, $sformatf("%s reset value %s", regs[i].label,
                                                                 when));
    end
    rtm_report::check(env.sys.irq === 2'b00, {"irq low ", when});
  endtask

  // Read-write registers keep exactly their implemented bits
  task check_read_write();
    foreach (regs[i]) begin
      bit [31:0] value;
      if (regs[i].access != RW) continue;
      env.apb.write(regs[i].addr, '1);
      env.apb.read_check(regs[i].addr, regs[i].mask, {regs[i].label, " all ones"});
      env.apb.write(regs[i].addr, '0);
      env.apb.read_check(regs[i].addr, 0, {regs[i].label, " all zeros"});
      value = $urandom();
      env.apb.write(regs[i].addr, value);
      env.apb.read_check(regs[i].addr, value & regs[i].mask, {regs[i].label, " random value"});
    end
  endtask

  // Byte strobes select the lanes written
  task check_strobes();
    bit [31:0] old_value, new_value, expected;
    for (int strb = 0; strb < 16; strb++) begin
      old_value = $urandom();
      new_value = $urandom();
      env.apb.write(RTM_REG_DESC_TAG, old_value);
      env.apb.write(RTM_REG_DESC_TAG, new_value, 4'(strb));
      for (int lane = 0; lane < 4; lane++)
        expected[8*lane+:8] = strb[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
      env.apb.read_check(RTM_REG_DESC_TAG, expected, $sformatf("DESC_TAG with PSTRB %4b", strb));
    end

    // Exercise lanes on a register with a sparse field layout
    env.apb.write(RTM_REG_PYR_KERNEL, 32'h0000_0000);
    env.apb.write(RTM_REG_PYR_KERNEL, 32'hFFFF_FFFF, 4'b0010);
    env.apb.read_check(RTM_REG_PYR_KERNEL, 32'h0000_0100, "PYR_KERNEL lane 1 only");
    env.apb.write(RTM_REG_PYR_KERNEL, 32'hFFFF_FFFF, 4'b1000);
    env.apb.read_check(RTM_REG_PYR_KERNEL, 32'hFF00_0100, "PYR_KERNEL lanes 1 and 3");
  endtask

  // Writes to read-only registers are ignored without an error
  task check_read_only();
    foreach (regs[i]) begin
      if (regs[i].access != RO) continue;
      env.apb.write(regs[i].addr, ~regs[i].reset);
      env.apb.read_check(regs[i].addr, regs[i].reset, {regs[i].label, " ignores writes"});
    end

    // Clearing bits that are not set leaves them clear
    env.apb.write(RTM_REG_STICKY, '1);
    env.apb.read_check(RTM_REG_STICKY, 0, "STICKY write of ones when clear");
    env.apb.write(RTM_REG_IRQ_RAW, '1);
    env.apb.read_check(RTM_REG_IRQ_RAW, 0, "IRQ_RAW write of ones when clear");
  endtask

  // Unmapped offsets answer with PSLVERR and read as zero
  task check_unmapped();
    bit [11:0] addrs[$] = '{12'h01C, 12'h02C, 12'h038, 12'h03C, 12'h070, 12'h07C, 12'h0AC,
                            12'h0FC, 12'h124, 12'h1CC, 12'h800, 12'hFFC};

    // Add random offsets and addresses off the word grid
    repeat (12) begin
      bit [11:0] addr = 12'($urandom_range(0, 1023) * 4);
      if (!mapped(addr)) addrs.push_back(addr);
    end
    foreach (regs[i]) if (i % 4 == 0) addrs.push_back(regs[i].addr | 12'($urandom_range(1, 3)));
    env.apb.write(RTM_REG_AXI_ATTR, 32'h0000_1234);
    foreach (addrs[i]) begin
      bit [31:0] data;
      env.apb.read(addrs[i], data, 1'b1);
      rtm_report::check(data == 0, $sformatf("unmapped 0x%03h reads zero (0x%08h)", addrs[i], data));
      env.apb.write(addrs[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    env.apb.read_check(RTM_REG_AXI_ATTR, 32'h0000_1234, "AXI_ATTR untouched by unmapped writes");
    rtm_report::check(env.sys.irq === 2'b00, "irq low after unmapped accesses");
  endtask

  // CMD acts only when lane 0 is written
  task check_cmd_lane();
    bit [31:0] status;
    env.apb.write(RTM_REG_CMD, 32'd1 << RTM_CMD_PUSH, 4'b1110);
    env.wait_cycles(4);
    env.read_status(status);
    rtm_report::check(status[RTM_STATUS_DQ_COUNT_LSB+:4] == 0 && !status[RTM_STATUS_BUSY],
                      $sformatf("CMD.PUSH without PSTRB[0] is ignored (STATUS 0x%08h)", status));
  endtask

  // PREADY stays low through reset, then an access in the first cycle
  task check_reset_access();
    bit [31:0] data;
    bit slverr;

    // Hold an access open across the reset
    env.sys.rst_n <= 1'b0;
    env.mem.set_reset(1);
    @(posedge env.sys.clk);
    env.apb.setup(1'b0, RTM_REG_ID, 0, 4'h0);
    @(posedge env.sys.clk);
    env.apb.vif.penable <= 1'b1;
    repeat (6) begin
      @(posedge env.sys.clk);
      rtm_report::check(env.apb.vif.pready === 1'b0, "PREADY low during reset");
    end
    env.sb.on_reset();
    env.apb.idle();
    env.mem.set_reset(0);
    env.sys.rst_n <= 1'b1;

    // Read in the first cycle after reset
    env.apb.setup(1'b0, RTM_REG_ID, 0, 4'h0);
    @(posedge env.sys.clk);
    env.apb.finish(data, slverr);
    rtm_report::check(!slverr && data == RTM_ID_VALUE,
                      $sformatf("ID read in the first cycle after reset: 0x%08h, PSLVERR %0b", data,
                                slverr));

    // Write in the first cycle after another reset
    env.reset_block(5);
    env.apb.setup(1'b1, RTM_REG_DESC_TAG, 32'hC0DE_0001, 4'hF);
    @(posedge env.sys.clk);
    env.apb.finish(data, slverr);
    rtm_report::check(!slverr, "DESC_TAG write in the first cycle after reset");
    env.apb.read_check(RTM_REG_DESC_TAG, 32'hC0DE_0001, "DESC_TAG written in the first cycle");
  endtask

  virtual task run();
    build_map();

    phase("reset values");
    check_reset_values("after power-up reset");

    phase("read-write registers");
    check_read_write();

    phase("byte strobes");
    check_strobes();

    phase("read-only and write-one-to-clear registers");
    check_read_only();

    phase("unmapped addresses");
    check_unmapped();

    phase("command lane");
    check_cmd_lane();

    phase("reset values after a reset of the block");
    env.reset_block(4);
    check_reset_values("after a second reset");

    phase("access in the first cycle after reset");
    check_reset_access();
  endtask
endclass
