// Register file testbench

module tb_csr #(
    parameter int STAGES  = 32,
    parameter int LINE_W  = 960,
    parameter int CHAIN_W = 960,
    parameter int CHAINS  = 1,
    parameter int SPAD_EN = 1,
    parameter int POST_EN = 1,
    parameter int TRI_EN  = 1
);

  // The shared definitions hold many constants this testbench does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_OPS = 1500;

  // Last mapped address and the page step
  localparam bit [11:0] LAST_MAPPED = 12'h3C8;
  localparam bit [11:0] PAGE = 12'h200;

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

  // Sequencer side, context c in slice c
  wire [1:0] desc_valid;
  logic [1:0] desc_ready = '0;
  wire [1165:0] desc_data;
  wire [7:0] desc_count;
  logic [1:0] cmpl_valid = '0;
  wire [1:0] cmpl_ready;
  logic [575:0] cmpl_data = '0;
  wire [1:0] abort_cmd;
  wire [1:0] err_clear_cmd;
  wire [1:0] sched_mode;
  logic [1:0] seq_busy = '0;
  logic [1:0] seq_halted = '0;
  logic [1:0] seq_aborting = '0;
  logic [1:0] seq_preempted = '0;
  logic [1:0] seq_saved = '0;
  logic [1:0] seq_drained = '0;
  logic seq_gdrained = 1'b0;
  logic seq_running = 1'b0;
  logic seq_run_ctx = 1'b0;
  logic [1:0] seq_mode = '0;
  logic [1:0] err_valid = '0;
  logic [15:0] err_code = '0;
  logic [7:0] err_channel = '0;
  logic [3:0] err_resp = '0;
  logic [63:0] err_addr = '0;
  logic [1:0] stray_pulse = '0;
  wire [1:0] irq;

  rtm_csr #(
      .STAGES (STAGES),
      .LINE_W (LINE_W),
      .CHAIN_W(CHAIN_W),
      .CHAINS (CHAINS),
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
      .m_desc_count (desc_count),
      .s_cmpl_valid (cmpl_valid),
      .s_cmpl_ready (cmpl_ready),
      .s_cmpl_data  (cmpl_data),
      .abort_cmd    (abort_cmd),
      .err_clear_cmd(err_clear_cmd),
      .sched_mode   (sched_mode),
      .seq_busy     (seq_busy),
      .seq_halted   (seq_halted),
      .seq_aborting (seq_aborting),
      .seq_preempted(seq_preempted),
      .seq_saved    (seq_saved),
      .seq_drained  (seq_drained),
      .seq_gdrained (seq_gdrained),
      .seq_running  (seq_running),
      .seq_run_ctx  (seq_run_ctx),
      .seq_mode     (seq_mode),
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

  // Count pulses seen by the sequencer side, per context and on both at once
  int abort_pulses[2];
  int clear_pulses[2];
  int abort_both;

  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (abort_cmd[c]) abort_pulses[c] <= abort_pulses[c] + 1;
      if (err_clear_cmd[c]) clear_pulses[c] <= clear_pulses[c] + 1;
    end
    if (abort_cmd == 2'b11) abort_both <= abort_both + 1;
  end

  // Count handshakes and refusals, to report what the random traffic did
  int takes[2];
  int records[2];
  int takes_both;
  int records_both;
  int refusals;

  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (desc_valid[c] && desc_ready[c]) takes[c] <= takes[c] + 1;
      if (cmpl_valid[c] && cmpl_ready[c]) records[c] <= records[c] + 1;
    end
    if ((desc_valid & desc_ready) == 2'b11) takes_both <= takes_both + 1;
    if ((cmpl_valid & cmpl_ready) == 2'b11) records_both <= records_both + 1;
    if (psel && penable && pready && pslverr) refusals <= refusals + 1;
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

  // Page registers at their offsets, and the global mode
  bit [31:0] model_rw[2][bit [11:0]];
  bit [31:0] model_irq_raw[2];
  bit [31:0] model_sticky[2];
  bit [1:0] model_sched;
  bit [582:0] model_dq[2][$];
  bit [287:0] model_cq[2][$];
  bit model_inflight[2];

  // Keep every function that reads no module variable out of line. Verilator
  // would otherwise copy it into each call site, which makes the C++ of a build
  // about three times larger.
  function automatic bit [11:0] offset_of(input bit [11:0] addr);
    /*verilator no_inline_task*/
    return addr & 12'h1FF;
  endfunction

  // Access type of a full address, from the register map of both pages
  function automatic access_t reg_access(input bit [11:0] addr);
    /*verilator no_inline_task*/
    bit [11:0] off;
    if (addr >= 12'h400) return ACC_NONE;
    off = offset_of(addr);
    case (off)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h014, 12'h028, 12'h030, 12'h034: return ACC_RO;
      12'h100, 12'h104, 12'h108, 12'h10C, 12'h110, 12'h114, 12'h118, 12'h11C, 12'h120:
      return ACC_RO;
      12'h1C4: return ACC_RO;
      12'h010, 12'h1C8: return ACC_WO;
      12'h018, 12'h020: return ACC_W1C;
      12'h024, 12'h1C0: return ACC_RW;
      default: begin
        if (off >= 12'h040 && off <= 12'h06C && off[1:0] == 2'b00) return ACC_RW;
        if (off >= 12'h080 && off <= 12'h0A8 && off[1:0] == 2'b00) return ACC_RW;
        return ACC_NONE;
      end
    endcase
  endfunction

  // Implemented bits of each read-write register
  function automatic bit [31:0] rw_mask(input bit [11:0] off);
    /*verilator no_inline_task*/
    case (off)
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

  function automatic bit [31:0] rw_reset(input bit [11:0] off);
    /*verilator no_inline_task*/
    case (off)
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
    /*verilator no_inline_task*/
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < 2; p++) begin
      model_rw[p].delete();
      for (int a = 0; a < 'h200; a += 4) begin
        if (reg_access(12'(a)) == ACC_RW && a != 'h1C0) model_rw[p][12'(a)] = rw_reset(12'(a));
      end
      model_irq_raw[p] = 0;
      model_sticky[p]  = 0;
      model_dq[p].delete();
      model_cq[p].delete();
      model_inflight[p] = 1'b0;
    end
    model_sched = 2'd0;
  endfunction

  // Pack a queue entry from the model registers of a page. Page numbers are
  // ints, of which only the low bits select a page.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit [582:0] model_entry(input int p);
    /* verilator lint_on UNUSEDSIGNAL */
    bit [582:0] e;
    e = '0;
    e[31:0] = model_rw[p][12'h040];
    e[33:32] = model_rw[p][12'h044][1:0];
    e[65:34] = model_rw[p][12'h048];
    e[97:66] = model_rw[p][12'h04C];
    e[129:98] = model_rw[p][12'h050];
    e[161:130] = model_rw[p][12'h054];
    e[193:162] = model_rw[p][12'h058];
    e[225:194] = model_rw[p][12'h05C];
    e[257:226] = model_rw[p][12'h060];
    e[289:258] = model_rw[p][12'h064];
    e[321:290] = model_rw[p][12'h068];
    e[353:322] = model_rw[p][12'h06C];
    e[365:354] = model_rw[p][12'h080][11:0];
    e[377:366] = model_rw[p][12'h080][27:16];
    e[380:378] = model_rw[p][12'h084][2:0];
    e[381] = model_rw[p][12'h084][4];
    e[413:382] = model_rw[p][12'h088];
    e[429:414] = model_rw[p][12'h08C][15:0];
    e[461:430] = model_rw[p][12'h090];
    e[477:462] = model_rw[p][12'h094][15:0];
    e[486:478] = model_rw[p][12'h098][8:0];
    e[494:487] = model_rw[p][12'h098][23:16];
    e[502:495] = model_rw[p][12'h098][31:24];
    e[518:503] = model_rw[p][12'h09C][15:0];
    e[534:519] = model_rw[p][12'h09C][31:16];
    e[550:535] = model_rw[p][12'h0A0][15:0];
    e[566:551] = model_rw[p][12'h0A4][15:0];
    e[582:567] = model_rw[p][12'h0A8][15:0];
    return e;
  endfunction

  // Whether the model offers a descriptor of a context
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit model_offer(input int p);
    /* verilator lint_on UNUSEDSIGNAL */
    return model_dq[p].size() != 0 && model_cq[p].size() + int'(model_inflight[p]) < 8;
  endfunction

  // Expected read value of any address
  function automatic bit [31:0] model_read(input bit [11:0] addr);
    bit [287:0] head;
    bit [11:0] off;
    int p;
    p = int'(addr[9]);
    off = offset_of(addr);
    head = (model_cq[p].size() != 0) ? model_cq[p][0] : '0;
    case (reg_access(
        addr
    ))
      ACC_NONE, ACC_WO: return 32'd0;
      ACC_RW: return (off == 12'h1C0) ? 32'(model_sched) : model_rw[p][off];
      default: ;
    endcase
    case (off)
      12'h000: return 32'h5254_4D41;
      12'h004: return {16'(CHAIN_W), 8'(CHAINS), 8'(STAGES)};
      12'h008: return {16'(2 * LINE_W), 16'(LINE_W)};
      12'h00C: return {29'd0, TRI_EN != 0, POST_EN != 0, SPAD_EN != 0};
      12'h014:
      return {
        19'd0,
        seq_preempted[p],
        4'(model_cq[p].size()),
        4'(model_dq[p].size()),
        seq_aborting[p],
        seq_drained[p],
        seq_halted[p],
        seq_busy[p]
      };
      12'h018: return model_sticky[p];
      12'h020: return model_irq_raw[p];
      12'h028: return model_irq_raw[p] & model_rw[p][12'h024];
      12'h030:
      return {err_valid[p], 17'd0, err_resp[2*p+:2], err_channel[4*p+:4], err_code[8*p+:8]};
      12'h034: return err_addr[32*p+:32];
      12'h1C4:
      return {
        22'd0, seq_mode, seq_saved, seq_preempted, 1'b0, seq_run_ctx, seq_running, seq_gdrained
      };
      default: begin
        if (off >= 12'h100 && off <= 12'h120) return head[32*((off-12'h100)>>2)+:32];
        return 32'd0;
      end
    endcase
  endfunction

  // Apply a write to the model, return the expected PSLVERR
  function automatic bit model_write(input bit [11:0] addr, input bit [31:0] data,
                                     input bit [3:0] strb);
    bit [31:0] bytes;
    bit [11:0] off;
    int p;
    p = int'(addr[9]);
    off = offset_of(addr);
    bytes = data & strobe_mask(strb);
    case (reg_access(
        addr
    ))
      ACC_NONE: return 1'b1;
      ACC_RW: begin
        if (off == 12'h1C0) begin
          if (!strb[0]) return 1'b0;
          if (data[1:0] == 2'd3) return 1'b1;
          model_sched = data[1:0];
          return 1'b0;
        end
        model_rw[p][off] = ((model_rw[p][off] & ~strobe_mask(strb)) | bytes) & rw_mask(off);
        return 1'b0;
      end
      ACC_W1C: begin
        if (off == 12'h018) model_sticky[p] &= ~(bytes & 32'h3);
        else model_irq_raw[p] &= ~(bytes & 32'h1F);
        return 1'b0;
      end
      ACC_WO: begin
        bit refused;
        refused = 1'b0;
        if (!strb[0]) return 1'b0;
        if (off == 12'h1C8) begin
          if (data[0]) begin
            model_dq[0].delete();
            model_dq[1].delete();
          end
          return 1'b0;
        end
        if (data[1] && model_cq[p].size() != 0) void'(model_cq[p].pop_front());
        if (data[2]) begin
          model_dq[p].delete();
        end else if (data[0]) begin
          if (model_dq[p].size() == 8) begin
            refused = 1'b1;
            model_sticky[p][0] = 1'b1;
            model_irq_raw[p][3] = 1'b1;
          end else begin
            model_dq[p].push_back(model_entry(p));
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
          "write 0x%03x data %08x strobe %x PSLVERR %0d expected %0d",
          addr,
          data,
          strb,
          err,
          expect_err
          ));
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
    for (int a = 0; a <= LAST_MAPPED; a += 4) begin
      if (reg_access(12'(a)) != ACC_NONE) reg_check(12'(a));
    end
  endtask

  // Compare the queue counts, offers, mode and interrupt lines with the model
  task automatic check_outputs(input string where);
    repeat (2) @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      check(desc_count[4*p+:4] == 4'(model_dq[p].size()), $sformatf(
            "%s: m_desc_count of context %0d is %0d, expected %0d",
            where,
            p,
            desc_count[4*p+:4],
            model_dq[p].size()
            ));
      check(irq[p] == ((model_irq_raw[p] & model_rw[p][12'h024]) != 0), $sformatf(
            "%s: irq[%0d] is %0d, IRQ_STATUS %02x",
            where,
            p,
            irq[p],
            model_irq_raw[p] & model_rw[p][12'h024]
            ));
    end
    check(sched_mode == model_sched, $sformatf(
          "%s: sched_mode %0d, expected %0d", where, sched_mode, model_sched));
  endtask

  // Check the offers once the descriptor queue has had time to show its head
  task automatic check_offers(input string where);
    repeat (4) @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      check(desc_valid[p] == model_offer(p), $sformatf(
            "%s: m_desc_valid[%0d] is %0d, expected %0d", where, p, desc_valid[p], model_offer(p)));
    end
  endtask

  // Take one descriptor like the sequencer does
  task automatic take_desc(input int p, output bit [582:0] data);
    int guard;
    guard = 0;
    @(negedge clk);
    while (!desc_valid[p]) begin
      @(negedge clk);
      guard++;
      if (guard > 100) break;
    end
    check(desc_valid[p], $sformatf("descriptor of context %0d offered", p));
    data = desc_data[583*p+:583];
    desc_ready[p] <= 1'b1;
    @(negedge clk);
    desc_ready[p] <= 1'b0;
    model_inflight[p] = 1'b1;
  endtask

  // Take one descriptor and compare it with the model queue head
  task automatic take_checked(input int p);
    bit [582:0] got;
    bit [582:0] expected;
    expected = model_dq[p].pop_front();
    take_desc(p, got);
    check(got == expected, $sformatf("descriptor of context %0d equals the model queue head", p));
  endtask

  // Take the head descriptors of both contexts in the same clock
  task automatic take_both();
    bit [582:0] expected[2];
    int guard;
    for (int p = 0; p < 2; p++) expected[p] = model_dq[p].pop_front();
    guard = 0;
    @(negedge clk);
    while (desc_valid != 2'b11 && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    check(desc_valid == 2'b11, "both descriptors offered");
    for (int p = 0; p < 2; p++) begin
      check(desc_data[583*p+:583] == expected[p], $sformatf(
            "descriptor of context %0d taken with the other equals its queue head", p));
    end
    desc_ready <= 2'b11;
    @(negedge clk);
    desc_ready <= 2'b00;
    model_inflight[0] = 1'b1;
    model_inflight[1] = 1'b1;
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void model_record(input int p, input bit [287:0] data);
    /* verilator lint_on UNUSEDSIGNAL */
    model_cq[p].push_back(data);
    model_inflight[p] = 1'b0;
    case (data[33:32])
      2'd0: model_irq_raw[p][0] = 1'b1;
      2'd1: model_irq_raw[p][1] = 1'b1;
      2'd2: model_irq_raw[p][2] = 1'b1;
      default: ;
    endcase
  endfunction

  // Push one record like the sequencer does
  task automatic push_cmpl(input int p, input bit [287:0] data);
    @(negedge clk);
    cmpl_valid[p] <= 1'b1;
    cmpl_data[288*p+:288] <= data;
    #1;
    while (!cmpl_ready[p]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    cmpl_valid[p] <= 1'b0;
    model_record(p, data);
  endtask

  // Push the records of both contexts in the same clock
  task automatic push_both(input bit [287:0] data0, input bit [287:0] data1);
    @(negedge clk);
    cmpl_valid <= 2'b11;
    cmpl_data  <= {data1, data0};
    #1;
    check(cmpl_ready == 2'b11, "both completion queues ready");
    @(posedge clk);
    #1;
    cmpl_valid <= 2'b00;
    model_record(0, data0);
    model_record(1, data1);
  endtask

  function automatic bit [287:0] random_record(input bit [1:0] outcome);
    /*verilator no_inline_task*/
    bit [287:0] r;
    for (int i = 0; i < 9; i++) r[i*32+:32] = $urandom;
    r[33:32] = outcome;
    return r;
  endfunction

  // Raise stray pulses for one clock
  task automatic pulse_stray(input bit [1:0] which);
    @(negedge clk);
    stray_pulse <= which;
    @(negedge clk);
    stray_pulse <= 2'b00;
    for (int p = 0; p < 2; p++) begin
      if (which[p]) begin
        model_irq_raw[p][4] = 1'b1;
        model_sticky[p][1]  = 1'b1;
      end
    end
  endtask

  // Pop every record and clear the events of a page
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic drain_page(input int p);
    /* verilator lint_on UNUSEDSIGNAL */
    bit [11:0] base;
    base = 12'(p) * PAGE;
    while (model_cq[p].size() != 0) reg_write(base + RTM_REG_CMD, 32'h2, 4'h1);
    reg_write(base + RTM_REG_IRQ_RAW, 32'h1F, 4'h1);
    reg_write(base + RTM_REG_STICKY, 32'h3, 4'h1);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
    model_reset();
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic randomize_job_registers(input int p);
    /* verilator lint_on UNUSEDSIGNAL */
    for (int a = 'h040; a <= 'h0A8; a += 4) begin
      if (reg_access(12'(a)) == ACC_RW) reg_write(12'(p) * PAGE + 12'(a), $urandom, 4'hF);
    end
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task automatic test_reset_values();
    $display("test: reset values of every register of both pages");
    check_all_mapped();
    check_outputs("reset");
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
    // Misaligned addresses inside registers of both pages and of the global block
    for (int i = 0; i < 32; i++) begin
      bit [11:0] a;
      a = 12'(64 + 4 * ($urandom % 12) + 1 + ($urandom % 3));
      if (i % 4 == 1) a += PAGE;
      if (i % 4 >= 2) begin
        do a = 12'h1C0 + 12'($urandom % 12); while (a[1:0] == 2'd0);
        if (i % 4 == 3) a += PAGE;
      end
      apb(1'b1, a, $urandom, 4'hF, rdata, err);
      if (!err) bad++;
    end
    check(bad == 0, $sformatf("%0d unmapped accesses without PSLVERR", bad));
    check_all_mapped();
    check_outputs("unmapped");
  endtask

  task automatic test_access_types();
    $display("test: access types and byte strobes of both pages");
    for (int round = 0; round < 6; round++) begin
      for (int a = 0; a <= LAST_MAPPED; a += 4) begin
        access_t acc;
        acc = reg_access(12'(a));
        if (acc == ACC_RW || acc == ACC_RO) begin
          reg_write(12'(a), $urandom, 4'($urandom));
        end
      end
      check_all_mapped();
      check_outputs("access types");
    end
    // Full strobes, all ones then all zeros
    for (int a = 0; a <= LAST_MAPPED; a += 4) begin
      if (reg_access(12'(a)) == ACC_RW) reg_write(12'(a), 32'hFFFF_FFFF, 4'hF);
    end
    check_all_mapped();
    for (int a = 0; a <= LAST_MAPPED; a += 4) begin
      if (reg_access(12'(a)) == ACC_RW) reg_write(12'(a), 32'h0, 4'hF);
    end
    check_all_mapped();
  endtask

  task automatic test_push_capture();
    bit [582:0] got;
    bit [582:0] expected[2][$];
    $display("test: a push captures the registers of its own page");
    for (int job = 0; job < 5; job++) begin
      for (int p = 0; p < 2; p++) begin
        randomize_job_registers(p);
        expected[p].push_back(model_entry(p));
        reg_write(12'(p) * PAGE + RTM_REG_CMD, 32'h1, 4'h1);
        reg_check(12'(p) * PAGE + RTM_REG_STATUS);
      end
    end
    check_outputs("pushes");
    // Rewrite the registers before the sequencer takes anything
    randomize_job_registers(0);
    randomize_job_registers(1);
    for (int job = 0; job < 5; job++) begin
      for (int p = 0; p < 2; p++) begin
        int q;
        q = (job % 2 == 0) ? p : 1 - p;
        take_desc(q, got);
        void'(model_dq[q].pop_front());
        check(got == expected[q][job], $sformatf("context %0d entry %0d matches its push", q, job));
        if (got != expected[q][job]) $display("  got %0h\n  exp %0h", got, expected[q][job]);
        push_cmpl(q, random_record(2'd0));
      end
    end
    reg_check(RTM_REG_STATUS);
    reg_check(PAGE + RTM_REG_STATUS);
    drain_page(0);
    drain_page(1);
    check_all_mapped();
  endtask

  task automatic test_cmd_strobe();
    $display("test: CMD and GCMD act only with PSTRB[0]");
    reg_write(RTM_REG_CMD, 32'h1, 4'h1);
    reg_write(PAGE + RTM_REG_CMD, 32'h1, 4'h1);
    reg_write(RTM_REG_CMD, 32'h1, 4'hE);
    reg_write(PAGE + RTM_REG_CMD, 32'h1, 4'hE);
    reg_write(RTM_REG_GCMD, 32'h1, 4'hE);
    reg_write(PAGE + RTM_REG_GCMD, 32'hFFFF_FFFF, 4'hE);
    reg_check(RTM_REG_STATUS);
    reg_check(PAGE + RTM_REG_STATUS);
    check(model_dq[0].size() == 1 && model_dq[1].size() == 1,
          "pushes and aborts without strobe ignored by the model");
    reg_write(RTM_REG_GCMD, 32'h1, 4'h1);
    check_all_mapped();
  endtask

  task automatic test_full_queue();
    bit [582:0] got;
    bit [582:0] expected[$];
    $display("test: a push to a full queue is refused, in its own page only");
    for (int p = 0; p < 2; p++) begin
      bit [11:0] base;
      bit [11:0] other;
      base  = 12'(p) * PAGE;
      other = 12'(1 - p) * PAGE;
      expected.delete();
      reg_write(RTM_REG_IRQ_EN, 32'h1F, 4'h1);
      reg_write(PAGE + RTM_REG_IRQ_EN, 32'h1F, 4'h1);
      for (int job = 0; job < 8; job++) begin
        randomize_job_registers(p);
        expected.push_back(model_entry(p));
        reg_write(base + RTM_REG_CMD, 32'h1, 4'h1);
      end
      reg_check(base + RTM_REG_STATUS);
      randomize_job_registers(p);
      reg_write(base + RTM_REG_CMD, 32'h1, 4'h1);
      for (int a = 'h014; a <= 'h028; a += 4) begin
        if (reg_access(12'(a)) != ACC_NONE) begin
          reg_check(base + 12'(a));
          reg_check(other + 12'(a));
        end
      end
      check_outputs("overflow");
      check(irq[p] == 1'b1 && irq[1-p] == 1'b0, $sformatf(
            "overflow of context %0d raises its irq alone", p));
      // The other page still takes a push
      reg_write(other + RTM_REG_CMD, 32'h1, 4'h1);
      reg_check(other + RTM_REG_STATUS);
      for (int job = 0; job < 8; job++) begin
        take_desc(p, got);
        void'(model_dq[p].pop_front());
        check(got == expected[job], $sformatf(
              "context %0d entry %0d kept after a refused push", p, job));
        push_cmpl(p, random_record(2'd0));
      end
      reg_write(other + RTM_REG_CMD, 32'h4, 4'h1);
      drain_page(0);
      drain_page(1);
      reg_write(RTM_REG_IRQ_EN, 32'h0, 4'h1);
      reg_write(PAGE + RTM_REG_IRQ_EN, 32'h0, 4'h1);
      repeat (2) @(negedge clk);
      check(irq == 2'b00, "irq falls after clearing");
      check_all_mapped();
    end
  endtask

  task automatic test_completion_queue();
    $display("test: completion queues, head registers and pop");
    for (int p = 0; p < 2; p++) begin
      bit [11:0] base;
      bit [11:0] other;
      base  = 12'(p) * PAGE;
      other = 12'(1 - p) * PAGE;
      reg_write(base + RTM_REG_CMD, 32'h2, 4'h1);
      check_all_mapped();
      for (int i = 0; i < 8; i++) begin
        randomize_job_registers(p);
        reg_write(base + RTM_REG_CMD, 32'h1, 4'h1);
        take_checked(p);
        push_cmpl(p, random_record(2'($urandom % 3)));
        reg_check(base + RTM_REG_CQ_TAG);
        reg_check(base + RTM_REG_CQ_PREEMPT_CYCLES);
        reg_check(base + RTM_REG_STATUS);
      end
      @(negedge clk);
      check(cmpl_ready[p] == 1'b0 && cmpl_ready[1-p] == 1'b1, $sformatf(
            "cmpl_ready of context %0d alone low with eight records", p));
      // No job is offered while the completion queue is full, the other page still is
      reg_write(base + RTM_REG_CMD, 32'h1, 4'h1);
      reg_write(other + RTM_REG_CMD, 32'h1, 4'h1);
      check_offers("full completion queue");
      check_all_mapped();
      for (int i = 0; i < 8; i++) begin
        if (i == 1) check_offers("one record popped");
        reg_write(base + RTM_REG_CMD, 32'h2, 4'h1);
        for (int a = 'h100; a <= 'h120; a += 4) reg_check(base + 12'(a));
      end
      reg_write(base + RTM_REG_CMD, 32'h2, 4'h1);
      check_all_mapped();
      // Seven records and one job in flight fill the queue
      for (int i = 0; i < 7; i++) begin
        take_checked(p);
        push_cmpl(p, random_record(2'd0));
        if (i == 0) begin
          randomize_job_registers(p);
          for (int j = 0; j < 8; j++) reg_write(base + RTM_REG_CMD, 32'h1, 4'h1);
        end
      end
      take_checked(p);
      check_offers("seventh record plus one in flight");
      push_cmpl(p, random_record(2'd1));
      check_offers("eight records");
      reg_write(base + RTM_REG_CMD, 32'h2, 4'h1);
      check_offers("a pop lets the next job through");
      check_all_mapped();
      reg_write(base + RTM_REG_CMD, 32'h4, 4'h1);
      reg_write(other + RTM_REG_CMD, 32'h4, 4'h1);
      drain_page(p);
      drain_page(1 - p);
    end
  endtask

  task automatic test_abort();
    int pulses_seen[2];
    int both_seen;
    $display("test: aborts empty their own queue, command pulses per context");
    for (int p = 0; p < 2; p++) begin
      bit [11:0] base;
      base = 12'(p) * PAGE;
      for (int i = 0; i < 4; i++) begin
        reg_write(RTM_REG_CMD, 32'h1, 4'h1);
        reg_write(PAGE + RTM_REG_CMD, 32'h1, 4'h1);
      end
      reg_check(RTM_REG_STATUS);
      reg_check(PAGE + RTM_REG_STATUS);
      pulses_seen = abort_pulses;
      reg_write(base + RTM_REG_CMD, 32'h4, 4'h1);
      repeat (2) @(negedge clk);
      check(abort_pulses[p] == pulses_seen[p] + 1 && abort_pulses[1-p] == pulses_seen[1-p],
            $sformatf("one abort pulse on context %0d alone", p));
      check_offers("abort of one context");
      reg_check(RTM_REG_STATUS);
      reg_check(PAGE + RTM_REG_STATUS);
      // Abort with a push in the same write leaves the queue empty
      reg_write(base + RTM_REG_CMD, 32'h5, 4'h1);
      reg_check(base + RTM_REG_STATUS);
      pulses_seen = clear_pulses;
      reg_write(base + RTM_REG_CMD, 32'h8, 4'h1);
      repeat (2) @(negedge clk);
      check(clear_pulses[p] == pulses_seen[p] + 1 && clear_pulses[1-p] == pulses_seen[1-p],
            $sformatf("one error clear pulse on context %0d alone", p));
      reg_write(base + RTM_REG_CMD, 32'h8, 4'h2);
      repeat (2) @(negedge clk);
      check(clear_pulses[p] == pulses_seen[p] + 1, "no pulse without PSTRB[0]");
      reg_write(12'(1 - p) * PAGE + RTM_REG_CMD, 32'h4, 4'h1);
    end
    // The global abort from either mirror empties both queues in one clock
    for (int m = 0; m < 2; m++) begin
      for (int i = 0; i < 3; i++) begin
        reg_write(RTM_REG_CMD, 32'h1, 4'h1);
        reg_write(PAGE + RTM_REG_CMD, 32'h1, 4'h1);
      end
      check_offers("before the global abort");
      pulses_seen = abort_pulses;
      both_seen   = abort_both;
      reg_write(12'(m) * PAGE + RTM_REG_GCMD, 32'h1, 4'h1);
      repeat (2) @(negedge clk);
      check(
          abort_pulses[0] == pulses_seen[0] + 1 && abort_pulses[1] == pulses_seen[1] + 1 &&
                abort_both == both_seen + 1,
          $sformatf(
          "GCMD.ABORT at 0x%03x pulses both contexts in one clock", 12'(m) * PAGE + RTM_REG_GCMD));
      check_offers("global abort");
      reg_check(RTM_REG_STATUS);
      reg_check(PAGE + RTM_REG_STATUS);
      reg_check(12'(m) * PAGE + RTM_REG_GCMD);
    end
    // A GCMD write without the abort bit does nothing
    reg_write(RTM_REG_CMD, 32'h1, 4'h1);
    pulses_seen = abort_pulses;
    reg_write(PAGE + RTM_REG_GCMD, 32'hFFFF_FFFE, 4'hF);
    repeat (2) @(negedge clk);
    check(abort_pulses == pulses_seen, "no abort from GCMD without bit 0");
    reg_check(RTM_REG_STATUS);
    reg_write(RTM_REG_GCMD, 32'h1, 4'h1);
    check_all_mapped();
  endtask

  task automatic test_interrupts();
    $display("test: interrupt raw, enable, status and line of each context");
    for (int round = 0; round < 24; round++) begin
      int p;
      bit [11:0] base;
      bit [4:0] enable;
      p = $urandom % 2;
      base = 12'(p) * PAGE;
      enable = 5'($urandom);
      reg_write(base + RTM_REG_IRQ_EN, 32'(enable), 4'h1);
      case ($urandom % 4)
        0: pulse_stray(2'($urandom));
        1: begin
          reg_write(base + RTM_REG_CMD, 32'h1, 4'h1);
          take_checked(p);
          push_cmpl(p, random_record(2'($urandom % 3)));
          reg_write(base + RTM_REG_CMD, 32'h2, 4'h1);
        end
        2: reg_write(base + RTM_REG_IRQ_RAW, $urandom, 4'($urandom));
        default: reg_write(base + RTM_REG_STICKY, $urandom, 4'($urandom));
      endcase
      for (int q = 0; q < 2; q++) begin
        reg_check(12'(q) * PAGE + RTM_REG_IRQ_RAW);
        reg_check(12'(q) * PAGE + RTM_REG_IRQ_STATUS);
        reg_check(12'(q) * PAGE + RTM_REG_STICKY);
      end
      check_outputs("interrupts");
    end
    // Each line alone, then both
    for (int which = 1; which < 4; which++) begin
      reg_write(RTM_REG_IRQ_EN, 32'h10, 4'h1);
      reg_write(PAGE + RTM_REG_IRQ_EN, 32'h10, 4'h1);
      drain_page(0);
      drain_page(1);
      pulse_stray(2'(which));
      check_outputs("one stray per context");
      check(irq == 2'(which), $sformatf("irq %b after strays %b", irq, 2'(which)));
    end
    for (int p = 0; p < 2; p++) begin
      drain_page(p);
      reg_write(12'(p) * PAGE + RTM_REG_IRQ_EN, 32'h0, 4'h1);
    end
    check_outputs("interrupts cleared");
  endtask

  // An event in the same clock as its W1C write stays set, the other page's
  // clear does not touch it
  task automatic test_set_over_clear();
    $display("test: an event wins over a clear in the same clock");
    reg_write(RTM_REG_IRQ_EN, 32'h1F, 4'h1);
    reg_write(PAGE + RTM_REG_IRQ_EN, 32'h1F, 4'h1);
    for (int round = 0; round < 4; round++) begin
      bit [11:0] addr;
      addr = 12'(round / 2) * PAGE + ((round % 2 == 0) ? RTM_REG_IRQ_RAW : RTM_REG_STICKY);
      pulse_stray(2'b11);
      @(negedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= addr;
      pwdata  <= 32'h1F;
      pstrb   <= 4'h1;
      @(negedge clk);
      penable     <= 1'b1;
      stray_pulse <= (round / 2 == 0) ? 2'b01 : 2'b10;
      @(negedge clk);
      psel        <= 1'b0;
      penable     <= 1'b0;
      stray_pulse <= 2'b00;
      void'(model_write(addr, 32'h1F, 4'h1));
      model_irq_raw[round/2][4] = 1'b1;
      model_sticky[round/2][1]  = 1'b1;
      for (int q = 0; q < 2; q++) begin
        reg_check(12'(q) * PAGE + RTM_REG_IRQ_RAW);
        reg_check(12'(q) * PAGE + RTM_REG_STICKY);
      end
      check_outputs("set over clear");
    end
    for (int p = 0; p < 2; p++) begin
      drain_page(p);
      reg_write(12'(p) * PAGE + RTM_REG_IRQ_EN, 32'h0, 4'h1);
    end
    check_all_mapped();
  endtask

  task automatic test_status_inputs();
    $display("test: status, error and global status registers mirror their inputs");
    for (int round = 0; round < 16; round++) begin
      @(negedge clk);
      seq_busy      <= 2'($urandom);
      seq_halted    <= 2'($urandom);
      seq_aborting  <= 2'($urandom);
      seq_preempted <= 2'($urandom);
      seq_saved     <= 2'($urandom);
      seq_drained   <= 2'($urandom);
      seq_gdrained  <= 1'($urandom);
      seq_running   <= 1'($urandom);
      seq_run_ctx   <= 1'($urandom);
      seq_mode      <= 2'($urandom);
      err_valid     <= 2'($urandom);
      err_code      <= 16'($urandom);
      err_channel   <= 8'($urandom);
      err_resp      <= 4'($urandom);
      err_addr      <= {$urandom, $urandom};
      for (int p = 0; p < 2; p++) begin
        reg_check(12'(p) * PAGE + RTM_REG_STATUS);
        reg_check(12'(p) * PAGE + RTM_REG_ERR_STATUS);
        reg_check(12'(p) * PAGE + RTM_REG_ERR_ADDR);
        reg_check(12'(p) * PAGE + RTM_REG_GSTATUS);
      end
    end
    // One input at a time, so that a swapped bit shows
    for (int bit_index = 0; bit_index < 12; bit_index++) begin
      @(negedge clk);
      {seq_busy, seq_halted, seq_aborting, seq_preempted, seq_saved, seq_drained} <= 12'(1) <<
          bit_index;
      {seq_gdrained, seq_running, seq_run_ctx, seq_mode} <= 5'(1) << (bit_index % 5);
      for (int p = 0; p < 2; p++) begin
        reg_check(12'(p) * PAGE + RTM_REG_STATUS);
        reg_check(12'(p) * PAGE + RTM_REG_GSTATUS);
      end
    end
  endtask

  task automatic test_global_registers();
    $display("test: identification and global registers read the same from both pages");
    for (int a = 'h000; a <= 'h00C; a += 4) begin
      reg_check(12'(a));
      reg_check(PAGE + 12'(a));
      reg_write(PAGE + 12'(a), $urandom, 4'hF);
      reg_check(12'(a));
    end
    // Every mode through either mirror, read back through both
    for (int round = 0; round < 16; round++) begin
      bit [11:0] mirror;
      bit [31:0] data;
      mirror = 12'(round % 2) * PAGE + RTM_REG_SCHED;
      data = $urandom;
      data[1:0] = 2'(round / 4);
      reg_write(mirror, data, 4'($urandom) | ((round % 3 != 0) ? 4'h1 : 4'h0));
      reg_check(RTM_REG_SCHED);
      reg_check(PAGE + RTM_REG_SCHED);
      check_outputs("scheduling mode");
    end
    // The reserved mode is refused from both mirrors and leaves the mode
    for (int mode = 0; mode < 3; mode++) begin
      reg_write(RTM_REG_SCHED, 32'(mode), 4'h1);
      reg_write(RTM_REG_SCHED, 32'hFFFF_FFFF, 4'hF);
      reg_write(PAGE + RTM_REG_SCHED, 32'h3, 4'h1);
      reg_check(RTM_REG_SCHED);
      reg_check(PAGE + RTM_REG_SCHED);
      check_outputs("reserved mode refused");
    end
    reg_write(RTM_REG_SCHED, 32'h0, 4'h1);
    reg_check(RTM_REG_GCMD);
    reg_check(PAGE + RTM_REG_GCMD);
    check_all_mapped();
  endtask

  // Both contexts hand over descriptors and records in the same clock
  task automatic test_both_contexts();
    $display("test: both contexts take and complete in the same clock");
    for (int round = 0; round < 10; round++) begin
      for (int p = 0; p < 2; p++) begin
        randomize_job_registers(p);
        reg_write(12'(p) * PAGE + RTM_REG_CMD, 32'h1, 4'h1);
      end
      take_both();
      check_offers("both taken");
      push_both(random_record(2'($urandom % 3)), random_record(2'($urandom % 3)));
      for (int p = 0; p < 2; p++) begin
        for (int a = 'h100; a <= 'h120; a += 4) reg_check(12'(p) * PAGE + 12'(a));
        reg_check(12'(p) * PAGE + RTM_REG_IRQ_RAW);
      end
      if (round % 3 == 2) begin
        drain_page(0);
        drain_page(1);
      end
    end
    drain_page(0);
    drain_page(1);
    check_all_mapped();
  endtask

  // Random register, command and sequencer traffic on both pages
  task automatic test_random_traffic();
    int kind;
    int takes_seen[2];
    int records_seen[2];
    int both_seen[3];
    int refusals_seen;
    $display("test: random traffic on both pages, %0d operations", RANDOM_OPS);
    takes_seen = takes;
    records_seen = records;
    both_seen = '{takes_both, records_both, abort_both};
    refusals_seen = refusals;
    for (int op = 0; op < RANDOM_OPS; op++) begin
      int p;
      bit [11:0] base;
      p = $urandom % 2;
      base = 12'(p) * PAGE;
      kind = $urandom % 100;
      if (kind < 20) begin
        bit [11:0] a;
        do a = 12'(4 * ($urandom % 128)); while (reg_access(a) != ACC_RW);
        reg_write(base + a, $urandom, 4'($urandom));
      end else if (kind < 35) begin
        reg_write(base + RTM_REG_CMD, 32'h1 | ($urandom % 4 == 0 ? 32'h2 : 32'h0), 4'h1);
      end else if (kind < 42) begin
        reg_write(base + RTM_REG_CMD, 32'h2, 4'h1);
      end else if (kind < 44) begin
        reg_write(base + RTM_REG_CMD, 32'h4 | ($urandom % 2), 4'h1);
      end else if (kind < 45) begin
        reg_write(base + RTM_REG_GCMD, 32'h1, 4'h1);
      end else if (kind < 49) begin
        reg_write(base + RTM_REG_SCHED, $urandom, 4'($urandom));
      end else if (kind < 62) begin
        if (!model_inflight[p] && model_offer(p)) take_checked(p);
      end else if (kind < 72) begin
        if (model_inflight[p]) push_cmpl(p, random_record(2'($urandom % 3)));
      end else if (kind < 76) begin
        if (!model_inflight[0] && !model_inflight[1] && model_offer(0) && model_offer(1))
          take_both();
      end else if (kind < 80) begin
        if (model_inflight[0] && model_inflight[1])
          push_both(random_record(2'($urandom % 3)), random_record(2'($urandom % 3)));
      end else if (kind < 84) begin
        pulse_stray(2'($urandom));
      end else if (kind < 88) begin
        reg_write(base + (($urandom % 2 != 0) ? RTM_REG_IRQ_RAW : RTM_REG_STICKY), $urandom,
                  4'($urandom));
      end else begin
        bit [11:0] a;
        do a = 12'(4 * ($urandom % 256)); while (reg_access(a) == ACC_NONE);
        reg_check(a);
      end
      check_outputs($sformatf("random operation %0d", op));
      if (op % 10 == 9) check_offers($sformatf("random operation %0d", op));
      if (op % 250 == 249) check_all_mapped();
    end
    // Finish the jobs in flight and empty both pages
    for (int p = 0; p < 2; p++) begin
      if (model_inflight[p]) push_cmpl(p, random_record(2'd0));
      reg_write(12'(p) * PAGE + RTM_REG_CMD, 32'h4, 4'h1);
      drain_page(p);
    end
    check_all_mapped();

    // Report the mix, every kind of event must have occurred
    $display("test: random traffic took %0d and %0d descriptors, %0d in the same clock",
             takes[0] - takes_seen[0], takes[1] - takes_seen[1], takes_both - both_seen[0]);
    $display("test: random traffic returned %0d and %0d records, %0d in the same clock",
             records[0] - records_seen[0], records[1] - records_seen[1],
             records_both - both_seen[1]);
    $display("test: random traffic had %0d global aborts and %0d refused writes",
             abort_both - both_seen[2], refusals - refusals_seen);
    check(
        takes[0] > takes_seen[0] && takes[1] > takes_seen[1] && takes_both > both_seen[0] &&
              records[0] > records_seen[0] && records[1] > records_seen[1] &&
              records_both > both_seen[1] && abort_both > both_seen[2] &&
              refusals > refusals_seen,
        "random traffic reached every kind of event");
  endtask

  task automatic test_reset_in_traffic();
    bit [31:0] rdata;
    bit err;
    int low;
    $display("test: reset during traffic, access in the first cycle after reset");
    for (int i = 0; i < 3; i++) begin
      for (int p = 0; p < 2; p++) begin
        randomize_job_registers(p);
        reg_write(12'(p) * PAGE + RTM_REG_CMD, 32'h1, 4'h1);
      end
    end
    reg_write(PAGE + RTM_REG_SCHED, 32'h2, 4'h1);
    reg_write(PAGE + RTM_REG_IRQ_EN, 32'h10, 4'h1);
    pulse_stray(2'b10);
    // Assert reset in the middle of a transfer
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= PAGE + RTM_REG_SIZE;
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
    paddr  <= PAGE + RTM_REG_ID;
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
    check(desc_valid == 2'b00, "queues empty after reset");
    check_all_mapped();
    check_outputs("after reset");
  endtask

  initial begin
    $display("tb_csr: started, CHAINS %0d STAGES %0d LINE_W %0d CHAIN_W %0d options %0d%0d%0d",
             CHAINS, STAGES, LINE_W, CHAIN_W, SPAD_EN, POST_EN, TRI_EN);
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
    if (selected("global_registers")) test_global_registers();
    if (selected("both_contexts")) test_both_contexts();
    if (selected("random_traffic")) test_random_traffic();
    if (selected("reset_in_traffic")) test_reset_in_traffic();
    do_reset(3);
    if (selected("reset_values")) test_reset_values();
    failed += unknown_cases();
    if (case_names.size() > 0 && passed == 0) begin
      $display("ERROR: the named cases made no check");
      failed++;
    end
    $display("tb_csr: finished after %0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
