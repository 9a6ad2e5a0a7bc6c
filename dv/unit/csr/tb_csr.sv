// Register file testbench

module tb_csr #(
    parameter int STAGES  = 32,
    parameter int LINE_W  = 960,
    parameter int CHAIN_W = 960,
    parameter int SPAD_EN = 1,
    parameter int POST_EN = 1,
    parameter int TRI_EN  = 1
);

  // The shared definitions hold many constants this testbench does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WATCHDOG_CYCLES = 200000;

  typedef enum {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } access_t;

  bit clk;
  bit rst_n = 1'b0;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // Sequencer side
  wire desc_valid;
  logic desc_ready = 1'b0;
  wire [582:0] desc_data;
  logic cmpl_valid = 1'b0;
  wire cmpl_ready;
  logic [223:0] cmpl_data = '0;
  wire abort_cmd;
  wire err_clear_cmd;
  logic seq_busy = 1'b0;
  logic seq_halted = 1'b0;
  logic seq_aborting = 1'b0;
  logic dma_drained = 1'b0;
  logic err_valid = 1'b0;
  logic [7:0] err_code = '0;
  logic [3:0] err_channel = '0;
  logic [1:0] err_resp = '0;
  logic [31:0] err_addr = '0;
  logic stray_pulse = 1'b0;
  wire irq;

  rtm_csr #(
      .STAGES (STAGES),
      .LINE_W (LINE_W),
      .CHAIN_W(CHAIN_W),
      .SPAD_EN(SPAD_EN),
      .POST_EN(POST_EN),
      .TRI_EN (TRI_EN)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (pstrb),
      .s_apb_pprot  (pprot),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .m_desc_valid (desc_valid),
      .m_desc_ready (desc_ready),
      .m_desc_data  (desc_data),
      .s_cmpl_valid (cmpl_valid),
      .s_cmpl_ready (cmpl_ready),
      .s_cmpl_data  (cmpl_data),
      .abort_cmd    (abort_cmd),
      .err_clear_cmd(err_clear_cmd),
      .seq_busy     (seq_busy),
      .seq_halted   (seq_halted),
      .seq_aborting (seq_aborting),
      .dma_drained  (dma_drained),
      .err_valid    (err_valid),
      .err_code     (err_code),
      .err_channel  (err_channel),
      .err_resp     (err_resp),
      .err_addr     (err_addr),
      .stray_pulse  (stray_pulse),
      .irq          (irq)
  );

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Fail a hung test
  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // Count pulses seen by the sequencer side
  int abort_pulses;
  int clear_pulses;

  always @(posedge clk) begin
    if (abort_cmd) abort_pulses <= abort_pulses + 1;
    if (err_clear_cmd) clear_pulses <= clear_pulses + 1;
  end

  // Case selection by +CASES=a,b
  string case_names[$];
  bit    case_seen[string];

  function automatic void read_cases();
    string list;
    int first;
    if (!$value$plusargs("CASES=%s", list)) return;
    first = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (i > first) case_names.push_back(list.substr(first, i - 1));
        first = i + 1;
      end
    end
    $display("%s: running only %0d named cases", "tb_csr", case_names.size());
  endfunction

  function automatic bit selected(input string name);
    if (case_names.size() == 0) return 1'b1;
    foreach (case_names[i]) begin
      if (case_names[i] == name) begin
        case_seen[name] = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Count every named case that does not exist as a failure
  function automatic int unknown_cases();
    int count = 0;
    foreach (case_names[i]) begin
      if (!case_seen.exists(case_names[i])) begin
        $display("ERROR: no case named %s", case_names[i]);
        count++;
      end
    end
    return count;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // ------------------------------------------------------------------
  // Register model
  // ------------------------------------------------------------------

  bit [31:0] model_rw[bit [11:0]];
  bit [31:0] model_irq_raw;
  bit [31:0] model_sticky;
  bit [582:0] model_dq[$];
  bit [223:0] model_cq[$];

  function automatic access_t reg_access(input bit [11:0] addr);
    case (addr)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h014, 12'h028, 12'h030, 12'h034: return ACC_RO;
      12'h100, 12'h104, 12'h108, 12'h10C, 12'h110, 12'h114, 12'h118: return ACC_RO;
      12'h010: return ACC_WO;
      12'h018, 12'h020: return ACC_W1C;
      12'h024: return ACC_RW;
      default: begin
        if (addr >= 12'h040 && addr <= 12'h06C && addr[1:0] == 2'b00) return ACC_RW;
        if (addr >= 12'h080 && addr <= 12'h0A8 && addr[1:0] == 2'b00) return ACC_RW;
        return ACC_NONE;
      end
    endcase
  endfunction

  // Implemented bits of each read-write register
  function automatic bit [31:0] rw_mask(input bit [11:0] addr);
    case (addr)
      12'h044: return 32'h0000_0003;
      12'h080: return 32'h0FFF_0FFF;
      12'h084: return 32'h0000_0017;
      12'h08C, 12'h094, 12'h0A0, 12'h0A4: return 32'h0000_FFFF;
      12'h0A8: return 32'h0000_7F7F;
      12'h098: return 32'hFFFF_01FF;
      12'h024: return 32'h0000_001F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit [31:0] rw_reset(input bit [11:0] addr);
    case (addr)
      12'h080: return {4'd0, 12'd1080, 4'd0, 12'd1920};
      12'h084: return 32'h0000_0004;
      12'h088: return 32'h1010_0804;
      12'h094: return 32'd1600;
      12'h098: return {8'd14, 8'd63, 7'd0, 9'd102};
      12'h09C: return {16'd3685, 16'd9014};
      12'h0A0: return 32'd7395;
      12'h0A4: return 32'd2048;
      12'h0A8: return 32'h0000_0303;
      default: return 32'd0;
    endcase
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic void model_reset();
    model_rw.delete();
    for (int a = 0; a < 4096; a += 4) begin
      if (reg_access(12'(a)) == ACC_RW) model_rw[12'(a)] = rw_reset(12'(a));
    end
    model_irq_raw = 0;
    model_sticky  = 0;
    model_dq.delete();
    model_cq.delete();
  endfunction

  // Pack a queue entry from the model registers
  function automatic bit [582:0] model_entry();
    bit [582:0] e;
    e = '0;
    e[31:0] = model_rw[12'h040];
    e[33:32] = model_rw[12'h044][1:0];
    e[65:34] = model_rw[12'h048];
    e[97:66] = model_rw[12'h04C];
    e[129:98] = model_rw[12'h050];
    e[161:130] = model_rw[12'h054];
    e[193:162] = model_rw[12'h058];
    e[225:194] = model_rw[12'h05C];
    e[257:226] = model_rw[12'h060];
    e[289:258] = model_rw[12'h064];
    e[321:290] = model_rw[12'h068];
    e[353:322] = model_rw[12'h06C];
    e[365:354] = model_rw[12'h080][11:0];
    e[377:366] = model_rw[12'h080][27:16];
    e[380:378] = model_rw[12'h084][2:0];
    e[381] = model_rw[12'h084][4];
    e[413:382] = model_rw[12'h088];
    e[429:414] = model_rw[12'h08C][15:0];
    e[461:430] = model_rw[12'h090];
    e[477:462] = model_rw[12'h094][15:0];
    e[486:478] = model_rw[12'h098][8:0];
    e[494:487] = model_rw[12'h098][23:16];
    e[502:495] = model_rw[12'h098][31:24];
    e[518:503] = model_rw[12'h09C][15:0];
    e[534:519] = model_rw[12'h09C][31:16];
    e[550:535] = model_rw[12'h0A0][15:0];
    e[566:551] = model_rw[12'h0A4][15:0];
    e[582:567] = model_rw[12'h0A8][15:0];
    return e;
  endfunction

  // Expected read value of any address
  function automatic bit [31:0] model_read(input bit [11:0] addr);
    bit [223:0] head;
    head = (model_cq.size() != 0) ? model_cq[0] : '0;
    case (reg_access(
        addr
    ))
      ACC_NONE, ACC_WO: return 32'd0;
      ACC_RW: return model_rw[addr];
      default: ;
    endcase
    case (addr)
      12'h000: return 32'h5254_4D41;
      12'h004: return {16'(CHAIN_W), 8'd0, 8'(STAGES)};
      12'h008: return {16'(2 * LINE_W), 16'(LINE_W)};
      12'h00C: return {29'd0, TRI_EN != 0, POST_EN != 0, SPAD_EN != 0};
      12'h014:
      return {
        20'd0,
        4'(model_cq.size()),
        4'(model_dq.size()),
        seq_aborting,
        dma_drained,
        seq_halted,
        seq_busy
      };
      12'h018: return model_sticky;
      12'h020: return model_irq_raw;
      12'h028: return model_irq_raw & model_rw[12'h024];
      12'h030: return {err_valid, 17'd0, err_resp, err_channel, err_code};
      12'h034: return err_addr;
      12'h100: return head[31:0];
      12'h104: return head[63:32];
      12'h108: return head[95:64];
      12'h10C: return head[127:96];
      12'h110: return head[159:128];
      12'h114: return head[191:160];
      12'h118: return head[223:192];
      default: return 32'd0;
    endcase
  endfunction

  // Apply a write to the model, return the expected PSLVERR
  function automatic bit model_write(input bit [11:0] addr, input bit [31:0] data,
                                     input bit [3:0] strb);
    bit [31:0] bytes;
    bytes = data & strobe_mask(strb);
    case (reg_access(
        addr
    ))
      ACC_NONE: return 1'b1;
      ACC_RW: begin
        model_rw[addr] = ((model_rw[addr] & ~strobe_mask(strb)) | bytes) & rw_mask(addr);
        return 1'b0;
      end
      ACC_W1C: begin
        if (addr == 12'h018) model_sticky &= ~(bytes & 32'h3);
        else model_irq_raw &= ~(bytes & 32'h1F);
        return 1'b0;
      end
      ACC_WO: begin
        bit refused;
        refused = 1'b0;
        if (!strb[0]) return 1'b0;
        if (data[1] && model_cq.size() != 0) void'(model_cq.pop_front());
        if (data[2]) begin
          model_dq.delete();
        end else if (data[0]) begin
          if (model_dq.size() == 8) begin
            refused = 1'b1;
            model_sticky[0] = 1'b1;
            model_irq_raw[3] = 1'b1;
          end else begin
            model_dq.push_back(model_entry());
          end
        end
        return refused;
      end
      default:  return 1'b0;
    endcase
  endfunction

  // ------------------------------------------------------------------
  // Bus tasks
  // ------------------------------------------------------------------

  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                     input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    int waits;
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write ? strb : 4'd0;
    pprot   <= 3'($urandom);
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      waits++;
    end
    if (waits != 0) check(1'b0, $sformatf("%0d wait states at 0x%03x", waits, addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Write through the bus and the model, check PSLVERR
  task automatic reg_write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb);
    // Read data is not defined for a write.
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    bit err;
    bit expect_err;
    expect_err = model_write(addr, data, strb);
    apb(1'b1, addr, data, strb, rdata, err);
    check(err == expect_err, $sformatf(
          "write 0x%03x PSLVERR %0d expected %0d", addr, err, expect_err));
  endtask

  // Read through the bus and compare against the model
  task automatic reg_check(input bit [11:0] addr);
    bit [31:0] rdata;
    bit err;
    bit [31:0] expected;
    apb(1'b0, addr, 32'd0, 4'd0, rdata, err);
    expected = model_read(addr);
    check(rdata == expected && err == (reg_access(addr) == ACC_NONE), $sformatf(
          "read 0x%03x = %08x err %0d, expected %08x err %0d",
          addr,
          rdata,
          err,
          expected,
          reg_access(
              addr
          ) == ACC_NONE
          ));
  endtask

  task automatic check_all_mapped();
    for (int a = 0; a <= 'h118; a += 4) begin
      if (reg_access(12'(a)) != ACC_NONE) reg_check(12'(a));
    end
  endtask

  // Take one descriptor like the sequencer does
  task automatic take_desc(output bit [582:0] data);
    int guard;
    guard = 0;
    @(negedge clk);
    while (!desc_valid) begin
      @(negedge clk);
      guard++;
      if (guard > 100) break;
    end
    check(desc_valid, "descriptor offered");
    data = desc_data;
    desc_ready <= 1'b1;
    @(negedge clk);
    desc_ready <= 1'b0;
  endtask

  // Take one descriptor and compare it with the model queue head
  task automatic take_checked();
    bit [582:0] got;
    bit [582:0] expected;
    expected = model_dq.pop_front();
    take_desc(got);
    check(got == expected, "descriptor equals the model queue head");
  endtask

  // Push one record like the sequencer does
  task automatic push_cmpl(input bit [223:0] data);
    @(negedge clk);
    cmpl_valid <= 1'b1;
    cmpl_data  <= data;
    #1;
    while (!cmpl_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    cmpl_valid <= 1'b0;
    model_cq.push_back(data);
    case (data[33:32])
      2'd0: model_irq_raw[0] = 1'b1;
      2'd1: model_irq_raw[1] = 1'b1;
      2'd2: model_irq_raw[2] = 1'b1;
      default: ;
    endcase
  endtask

  function automatic bit [223:0] random_record(input bit [1:0] outcome);
    bit [223:0] r;
    for (int i = 0; i < 7; i++) r[i*32+:32] = $urandom;
    r[33:32] = outcome;
    return r;
  endfunction

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
    model_reset();
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task automatic test_reset_values();
    $display("test: reset values of every register");
    check_all_mapped();
  endtask

  task automatic test_unmapped();
    bit [31:0] rdata;
    bit err;
    int bad;
    $display("test: unmapped addresses answer PSLVERR and change nothing");
    bad = 0;
    for (int a = 0; a < 4096; a += 4) begin
      if (reg_access(12'(a)) == ACC_NONE) begin
        apb(1'b1, 12'(a), $urandom, 4'hF, rdata, err);
        if (!err) bad++;
        apb(1'b0, 12'(a), 32'd0, 4'd0, rdata, err);
        if (!err || rdata != 0) bad++;
      end
    end
    // Misaligned addresses inside registers
    for (int i = 0; i < 16; i++) begin
      bit [11:0] a;
      a = 12'(64 + 4 * ($urandom % 12) + 1 + ($urandom % 3));
      apb(1'b1, a, $urandom, 4'hF, rdata, err);
      if (!err) bad++;
    end
    check(bad == 0, $sformatf("%0d unmapped accesses without PSLVERR", bad));
    check_all_mapped();
  endtask

  task automatic test_access_types();
    $display("test: access types and byte strobes");
    for (int round = 0; round < 6; round++) begin
      for (int a = 0; a <= 'h118; a += 4) begin
        access_t acc;
        acc = reg_access(12'(a));
        if (acc == ACC_RW || acc == ACC_RO) begin
          reg_write(12'(a), $urandom, 4'($urandom));
        end
      end
      check_all_mapped();
    end
    // Full strobes, all ones then all zeros
    for (int a = 0; a <= 'h118; a += 4) begin
      if (reg_access(12'(a)) == ACC_RW) reg_write(12'(a), 32'hFFFF_FFFF, 4'hF);
    end
    check_all_mapped();
    for (int a = 0; a <= 'h118; a += 4) begin
      if (reg_access(12'(a)) == ACC_RW) reg_write(12'(a), 32'h0, 4'hF);
    end
    check_all_mapped();
  endtask

  task automatic randomize_job_registers();
    for (int a = 'h040; a <= 'h0A8; a += 4) begin
      if (reg_access(12'(a)) == ACC_RW) reg_write(12'(a), $urandom, 4'hF);
    end
  endtask

  task automatic test_push_capture();
    bit [582:0] got;
    bit [582:0] expected[$];
    $display("test: a push captures the registers of its own job");
    for (int job = 0; job < 5; job++) begin
      randomize_job_registers();
      expected.push_back(model_entry());
      reg_write(RTM_REG_CMD, 32'h1, 4'h1);
      reg_check(RTM_REG_STATUS);
    end
    // Rewrite the registers pulses_seen the sequencer takes anything
    randomize_job_registers();
    for (int job = 0; job < 5; job++) begin
      take_desc(got);
      void'(model_dq.pop_front());
      check(got == expected[job], $sformatf("entry %0d matches its push", job));
      if (got != expected[job]) $display("  got %0h\n  exp %0h", got, expected[job]);
      push_cmpl(random_record(2'd0));
    end
    reg_check(RTM_REG_STATUS);
    // Leave the completion queue empty
    while (model_cq.size() != 0) reg_write(RTM_REG_CMD, 32'h2, 4'h1);
    reg_write(RTM_REG_IRQ_RAW, 32'h1F, 4'h1);
    check_all_mapped();
  endtask

  task automatic test_cmd_strobe();
    $display("test: CMD acts only with PSTRB[0]");
    reg_write(RTM_REG_CMD, 32'h1, 4'hE);
    reg_check(RTM_REG_STATUS);
    check(model_dq.size() == 0, "push without strobe ignored by the model");
  endtask

  task automatic test_full_queue();
    bit [582:0] got;
    bit [582:0] expected[$];
    $display("test: a push to a full queue is refused");
    reg_write(RTM_REG_IRQ_EN, 32'h1F, 4'h1);
    for (int job = 0; job < 8; job++) begin
      randomize_job_registers();
      expected.push_back(model_entry());
      reg_write(RTM_REG_CMD, 32'h1, 4'h1);
    end
    reg_check(RTM_REG_STATUS);
    randomize_job_registers();
    reg_write(RTM_REG_CMD, 32'h1, 4'h1);
    reg_check(RTM_REG_STICKY);
    reg_check(RTM_REG_IRQ_RAW);
    reg_check(RTM_REG_IRQ_STATUS);
    reg_check(RTM_REG_STATUS);
    @(negedge clk);
    check(irq == 1'b1, "overflow raises irq");
    for (int job = 0; job < 8; job++) begin
      take_desc(got);
      void'(model_dq.pop_front());
      check(got == expected[job], $sformatf("entry %0d kept after a refused push", job));
      push_cmpl(random_record(2'd0));
    end
    while (model_cq.size() != 0) reg_write(RTM_REG_CMD, 32'h2, 4'h1);
    reg_write(RTM_REG_STICKY, 32'h3, 4'h1);
    reg_write(RTM_REG_IRQ_RAW, 32'h1F, 4'h1);
    repeat (2) @(negedge clk);
    check(irq == 1'b0, "irq falls after clearing");
    check_all_mapped();
  endtask

  task automatic test_completion_queue();
    $display("test: completion queue, head registers and pop");
    reg_write(RTM_REG_CMD, 32'h2, 4'h1);
    check_all_mapped();
    for (int i = 0; i < 8; i++) begin
      randomize_job_registers();
      reg_write(RTM_REG_CMD, 32'h1, 4'h1);
      take_checked();
      push_cmpl(random_record(2'($urandom % 3)));
      reg_check(RTM_REG_CQ_TAG);
      reg_check(RTM_REG_STATUS);
    end
    @(negedge clk);
    check(cmpl_ready == 1'b0, "cmpl_ready low with eight records");
    // No job is offered while the completion queue is full
    reg_write(RTM_REG_CMD, 32'h1, 4'h1);
    repeat (4) @(negedge clk);
    check(desc_valid == 1'b0, "no descriptor offered without room for its record");
    check_all_mapped();
    for (int i = 0; i < 8; i++) begin
      if (i == 1) begin
        @(negedge clk);
        check(desc_valid == 1'b1, "descriptor offered once a record was popped");
      end
      reg_write(RTM_REG_CMD, 32'h2, 4'h1);
      for (int a = 'h100; a <= 'h118; a += 4) reg_check(12'(a));
    end
    reg_write(RTM_REG_CMD, 32'h2, 4'h1);
    check_all_mapped();
    // Seven records and one job in flight fill the queue
    for (int i = 0; i < 7; i++) begin
      take_checked();
      push_cmpl(random_record(2'd0));
      if (i == 0) begin
        randomize_job_registers();
        for (int j = 0; j < 8; j++) reg_write(RTM_REG_CMD, 32'h1, 4'h1);
      end
    end
    take_checked();
    repeat (3) @(negedge clk);
    check(desc_valid == 1'b0, "seventh record plus one in flight blocks the next job");
    push_cmpl(random_record(2'd1));
    repeat (3) @(negedge clk);
    check(desc_valid == 1'b0, "eight records block the next job");
    reg_write(RTM_REG_CMD, 32'h2, 4'h1);
    repeat (2) @(negedge clk);
    check(desc_valid == 1'b1, "a pop lets the next job through");
    check_all_mapped();
    while (model_cq.size() != 0) reg_write(RTM_REG_CMD, 32'h2, 4'h1);
    reg_write(RTM_REG_IRQ_RAW, 32'h1F, 4'h1);
  endtask

  task automatic test_abort();
    int pulses_seen;
    $display("test: abort empties the descriptor queue, command pulses");
    for (int i = 0; i < 4; i++) reg_write(RTM_REG_CMD, 32'h1, 4'h1);
    reg_check(RTM_REG_STATUS);
    pulses_seen = abort_pulses;
    reg_write(RTM_REG_CMD, 32'h4, 4'h1);
    repeat (2) @(negedge clk);
    check(abort_pulses == pulses_seen + 1, "one abort pulse");
    check(desc_valid == 1'b0, "queue empty after abort");
    reg_check(RTM_REG_STATUS);
    // Abort with a push in the same write leaves the queue empty
    reg_write(RTM_REG_CMD, 32'h5, 4'h1);
    reg_check(RTM_REG_STATUS);
    pulses_seen = clear_pulses;
    reg_write(RTM_REG_CMD, 32'h8, 4'h1);
    repeat (2) @(negedge clk);
    check(clear_pulses == pulses_seen + 1, "one error clear pulse");
    reg_write(RTM_REG_CMD, 32'h8, 4'h2);
    repeat (2) @(negedge clk);
    check(clear_pulses == pulses_seen + 1, "no pulse without PSTRB[0]");
  endtask

  task automatic test_interrupts();
    $display("test: interrupt raw, enable, status and line");
    for (int round = 0; round < 12; round++) begin
      bit [4:0] enable;
      enable = 5'($urandom);
      reg_write(RTM_REG_IRQ_EN, 32'(enable), 4'h1);
      case ($urandom % 4)
        0: begin
          @(negedge clk);
          stray_pulse <= 1'b1;
          @(negedge clk);
          stray_pulse <= 1'b0;
          model_irq_raw[4] = 1'b1;
          model_sticky[1]  = 1'b1;
        end
        1: begin
          reg_write(RTM_REG_CMD, 32'h1, 4'h1);
          take_checked();
          push_cmpl(random_record(2'($urandom % 3)));
          reg_write(RTM_REG_CMD, 32'h2, 4'h1);
        end
        2: reg_write(RTM_REG_IRQ_RAW, $urandom, 4'($urandom));
        default: reg_write(RTM_REG_STICKY, $urandom, 4'($urandom));
      endcase
      reg_check(RTM_REG_IRQ_RAW);
      reg_check(RTM_REG_IRQ_STATUS);
      reg_check(RTM_REG_STICKY);
      @(negedge clk);
      check(irq == ((model_irq_raw & model_rw[12'h024]) != 0), "irq line follows IRQ_STATUS");
    end
    reg_write(RTM_REG_IRQ_RAW, 32'h1F, 4'h1);
    reg_write(RTM_REG_STICKY, 32'h3, 4'h1);
    reg_write(RTM_REG_IRQ_EN, 32'h0, 4'h1);
  endtask

  // An event in the same clock as its W1C write stays set
  task automatic test_set_over_clear();
    $display("test: an event wins over a clear in the same clock");
    reg_write(RTM_REG_IRQ_EN, 32'h1F, 4'h1);
    for (int round = 0; round < 2; round++) begin
      @(negedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= (round == 0) ? RTM_REG_IRQ_RAW : RTM_REG_STICKY;
      pwdata  <= 32'h1F;
      pstrb   <= 4'h1;
      @(negedge clk);
      penable     <= 1'b1;
      stray_pulse <= 1'b1;
      @(negedge clk);
      psel        <= 1'b0;
      penable     <= 1'b0;
      stray_pulse <= 1'b0;
      void'(model_write((round == 0) ? RTM_REG_IRQ_RAW : RTM_REG_STICKY, 32'h1F, 4'h1));
      model_irq_raw[4] = 1'b1;
      model_sticky[1]  = 1'b1;
      reg_check(RTM_REG_IRQ_RAW);
      reg_check(RTM_REG_STICKY);
    end
    reg_write(RTM_REG_IRQ_RAW, 32'h1F, 4'h1);
    reg_write(RTM_REG_STICKY, 32'h3, 4'h1);
    reg_write(RTM_REG_IRQ_EN, 32'h0, 4'h1);
    check_all_mapped();
  endtask

  task automatic test_status_inputs();
    $display("test: status and error registers mirror their inputs");
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      seq_busy     <= 1'($urandom);
      seq_halted   <= 1'($urandom);
      seq_aborting <= 1'($urandom);
      dma_drained  <= 1'($urandom);
      err_valid    <= 1'($urandom);
      err_code     <= 8'($urandom);
      err_channel  <= 4'($urandom);
      err_resp     <= 2'($urandom);
      err_addr     <= $urandom;
      reg_check(RTM_REG_STATUS);
      reg_check(RTM_REG_ERR_STATUS);
      reg_check(RTM_REG_ERR_ADDR);
    end
  endtask

  task automatic test_reset_in_traffic();
    bit [31:0] rdata;
    bit err;
    int low;
    $display("test: reset during traffic, access in the first cycle after reset");
    for (int i = 0; i < 3; i++) begin
      randomize_job_registers();
      reg_write(RTM_REG_CMD, 32'h1, 4'h1);
    end
    // Assert reset in the middle of a transfer
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= RTM_REG_SIZE;
    pwdata  <= 32'h0123_0456;
    pstrb   <= 4'hF;
    rst_n   <= 1'b0;
    @(negedge clk);
    penable <= 1'b1;
    low = 0;
    repeat (4) begin
      @(negedge clk);
      if (!pready) low++;
    end
    check(low == 4, "PREADY low during reset");
    psel    <= 1'b0;
    penable <= 1'b0;
    model_reset();
    // The setup phase falls in the first cycle after reset
    rst_n  <= 1'b1;
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= RTM_REG_ID;
    @(negedge clk);
    penable <= 1'b1;
    #1;
    check(pready == 1'b1, "PREADY high in the first access phase");
    rdata = prdata;
    err   = pslverr;
    check(rdata == RTM_ID_VALUE && !err, "ID read right after reset");
    @(posedge clk);
    #1;
    psel    <= 1'b0;
    penable <= 1'b0;
    check(desc_valid == 1'b0, "queue empty after reset");
    check_all_mapped();
  endtask

  initial begin
    $display("tb_csr: started, STAGES %0d LINE_W %0d CHAIN_W %0d options %0d%0d%0d", STAGES,
             LINE_W, CHAIN_W, SPAD_EN, POST_EN, TRI_EN);
    model_reset();
    repeat (3) @(negedge clk);
    // A read during reset sees PREADY low
    @(negedge clk);
    check(pready == 1'b0, "PREADY low in reset");
    rst_n <= 1'b1;
    model_reset();
    read_cases();
    if (selected("reset_values")) test_reset_values();
    if (selected("unmapped")) test_unmapped();
    if (selected("access_types")) test_access_types();
    if (selected("cmd_strobe")) test_cmd_strobe();
    if (selected("push_capture")) test_push_capture();
    if (selected("full_queue")) test_full_queue();
    if (selected("completion_queue")) test_completion_queue();
    if (selected("abort")) test_abort();
    if (selected("interrupts")) test_interrupts();
    if (selected("set_over_clear")) test_set_over_clear();
    if (selected("status_inputs")) test_status_inputs();
    if (selected("reset_in_traffic")) test_reset_in_traffic();
    do_reset(3);
    if (selected("reset_values")) test_reset_values();
    failed += unknown_cases();
    if (case_names.size() > 0 && passed == 0) begin
      $display("ERROR: the named cases made no check");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
