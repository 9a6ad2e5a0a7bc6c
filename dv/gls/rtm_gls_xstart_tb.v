// Netlist leaving reset from unknown state

`timescale 1ns / 1ps

module rtm_gls_xstart_tb;
  localparam integer PERIOD = 10;
  parameter integer RESET_CYCLES = 16;
  parameter integer IDLE_CYCLES = 200;
  localparam integer APB_TIMEOUT = 32;
  localparam integer CONTROL_W = 9;
  localparam integer REPORT_LIMIT = 20;

  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_BUILD_STAGES = 12'h004;
  localparam [11:0] REG_STATUS = 12'h014;
  localparam [11:0] REG_IRQ_RAW = 12'h020;
  localparam [11:0] REG_GSTATUS = 12'h1C4;
  localparam [11:0] PAGE_STRIDE = 12'h200;
  localparam [31:0] ID_VALUE = 32'h5254_4D41;

  reg          clk;
  reg          rst_n;

  reg          s_apb_psel;
  reg          s_apb_penable;
  reg          s_apb_pwrite;
  reg  [ 11:0] s_apb_paddr;
  reg  [ 31:0] s_apb_pwdata;
  reg  [  3:0] s_apb_pstrb;
  reg  [  2:0] s_apb_pprot;
  wire [ 31:0] s_apb_prdata;
  wire         s_apb_pready;
  wire         s_apb_pslverr;

  wire [  4:0] m_axi_awid;
  wire [ 31:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_awlock;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire [  3:0] m_axi_awqos;
  wire         m_axi_awvalid;
  reg          m_axi_awready;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  reg          m_axi_wready;
  reg  [  4:0] m_axi_bid;
  reg  [  1:0] m_axi_bresp;
  reg          m_axi_bvalid;
  wire         m_axi_bready;
  wire [  4:0] m_axi_arid;
  wire [ 31:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_arlock;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire [  3:0] m_axi_arqos;
  wire         m_axi_arvalid;
  reg          m_axi_arready;
  reg  [  4:0] m_axi_rid;
  reg  [255:0] m_axi_rdata;
  reg  [  1:0] m_axi_rresp;
  reg          m_axi_rlast;
  reg          m_axi_rvalid;
  wire         m_axi_rready;
  wire [  1:0] irq;

  integer      checks;
  integer      failures;
  integer      cycle;
  integer      bit_index;
  reg          ready_level;

  wire         macro_done;
  wire [  7:0] macro_failures;

  rtm_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq          (irq)
  );

  // Macro models on their own
  rtm_gls_macro_x u_macro_x (
      .clk     (clk),
      .done    (macro_done),
      .failures(macro_failures)
  );

  // Control outputs, in the order of control_name
  wire [CONTROL_W-1:0] control = {
    s_apb_pready,
    s_apb_pslverr,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  function [8*16-1:0] control_name;
    input integer index;
    begin
      case (index)
        8: control_name = "s_apb_pready";
        7: control_name = "s_apb_pslverr";
        6: control_name = "m_axi_awvalid";
        5: control_name = "m_axi_wvalid";
        4: control_name = "m_axi_bready";
        3: control_name = "m_axi_arvalid";
        2: control_name = "m_axi_rready";
        1: control_name = "irq[1]";
        default: control_name = "irq[0]";
      endcase
    end
  endfunction

  // Count the unknown bits of the control outputs
  function integer unknown_controls;
    input [CONTROL_W-1:0] value;
    integer index;
    begin
      unknown_controls = 0;
      for (index = 0; index < CONTROL_W; index = index + 1) begin
        if (value[index] !== 1'b0 && value[index] !== 1'b1) begin
          unknown_controls = unknown_controls + 1;
        end
      end
    end
  endfunction

  // Check every control output once, naming each unknown one
  task check_controls;
    input [8*24-1:0] when;
    begin
      checks = checks + 1;
      if (unknown_controls(control) != 0) begin
        failures = failures + 1;
        for (bit_index = 0; bit_index < CONTROL_W; bit_index = bit_index + 1) begin
          if (failures <= REPORT_LIMIT && control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
            $display("gls-xstart: FAIL %0s cycle %0d: %0s is %b", when, cycle,
                     control_name(bit_index), control[bit_index]);
          end
        end
      end
    end
  endtask

  // Hold every input idle
  task drive_idle;
    begin
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = 1'b0;
      s_apb_paddr   = 12'd0;
      s_apb_pwdata  = 32'd0;
      s_apb_pstrb   = 4'd0;
      s_apb_pprot   = 3'd0;
      m_axi_awready = ready_level;
      m_axi_wready  = ready_level;
      m_axi_bid     = 5'd0;
      m_axi_bresp   = 2'd0;
      m_axi_bvalid  = 1'b0;
      m_axi_arready = ready_level;
      m_axi_rid     = 5'd0;
      m_axi_rdata   = 256'd0;
      m_axi_rresp   = 2'd0;
      m_axi_rlast   = 1'b0;
      m_axi_rvalid  = 1'b0;
    end
  endtask

  // Advance one cycle: inputs change after the rising edge, outputs are sampled at the falling edge
  task next_cycle;
    begin
      @(posedge clk);
      #1;
      cycle = cycle + 1;
    end
  endtask

  // Idle cycles after reset, every control output known in each
  task idle_cycles;
    input integer count;
    integer index;
    begin
      for (index = 0; index < count; index = index + 1) begin
        @(negedge clk);
        check_controls("idle");
        next_cycle;
      end
    end
  endtask

  // Read one register and check that the data and the response are known
  task apb_read;
    input [11:0] addr;
    input check_value;
    input [31:0] value;
    integer wait_cycles;
    reg done;
    begin
      s_apb_psel    = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = 1'b0;
      s_apb_paddr   = addr;
      @(negedge clk);
      check_controls("APB setup");
      next_cycle;
      s_apb_penable = 1'b1;
      done = 1'b0;
      wait_cycles = 0;
      while (!done && wait_cycles < APB_TIMEOUT) begin
        @(negedge clk);
        check_controls("APB access");
        if (s_apb_pready === 1'b1) begin
          done = 1'b1;
          checks = checks + 1;
          if (^s_apb_prdata === 1'bx || s_apb_pslverr !== 1'b0) begin
            failures = failures + 1;
            $display("gls-xstart: FAIL read of 0x%03h returned %h with PSLVERR %b", addr,
                     s_apb_prdata, s_apb_pslverr);
          end else if (check_value && s_apb_prdata !== value) begin
            failures = failures + 1;
            $display("gls-xstart: FAIL read of 0x%03h returned %h, expected %h", addr,
                     s_apb_prdata, value);
          end else begin
            $display("gls-xstart: read of 0x%03h returned %h, known", addr, s_apb_prdata);
          end
        end
        next_cycle;
        wait_cycles = wait_cycles + 1;
      end
      if (!done) begin
        checks = checks + 1;
        failures = failures + 1;
        $display("gls-xstart: FAIL read of 0x%03h got no PREADY within %0d cycles", addr,
                 APB_TIMEOUT);
      end
      drive_idle;
    end
  endtask

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    checks   = 0;
    failures = 0;
    cycle    = 0;
    rst_n    = 1'b0;
    ready_level = 1'b0;
    drive_idle;

    // Show that the netlist starts unknown
    #1;
    $display("gls-xstart: before the first clock edge %0d of %0d control outputs are unknown",
             unknown_controls(control), CONTROL_W);
    checks = checks + 1;
    if (^{m_axi_awaddr, m_axi_araddr, m_axi_awvalid, m_axi_arvalid, m_axi_wvalid, irq} !== 1'bx) begin
      failures = failures + 1;
      $display("gls-xstart: FAIL every AXI address and valid is known before the first edge, so the netlist does not start from X");
    end

    // Hold reset, then release it after a rising edge
    $display("gls-xstart: reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) next_cycle;
    rst_n = 1'b1;
    cycle = 0;

    // Hold the AXI ready inputs low first, so that no handshake can clear an unknown valid
    $display("gls-xstart: %0d idle cycles after reset with AXI ready low, %0d with it high",
             IDLE_CYCLES / 2, IDLE_CYCLES - IDLE_CYCLES / 2);
    idle_cycles(IDLE_CYCLES / 2);
    ready_level = 1'b1;
    drive_idle;
    idle_cycles(IDLE_CYCLES - IDLE_CYCLES / 2);

    $display("gls-xstart: APB reads after reset");
    apb_read(REG_STATUS, 1'b0, 32'd0);
    apb_read(REG_IRQ_RAW, 1'b0, 32'd0);
    apb_read(PAGE_STRIDE + REG_STATUS, 1'b0, 32'd0);
    apb_read(PAGE_STRIDE + REG_IRQ_RAW, 1'b0, 32'd0);
    apb_read(REG_GSTATUS, 1'b0, 32'd0);
    apb_read(REG_BUILD_STAGES, 1'b0, 32'd0);
    apb_read(REG_ID, 1'b1, ID_VALUE);
    apb_read(PAGE_STRIDE + REG_ID, 1'b1, ID_VALUE);
    idle_cycles(50);

    // Add the macro model check
    checks = checks + 1;
    if (macro_done !== 1'b1 || macro_failures !== 8'd0) begin
      failures = failures + 1;
      $display("gls-xstart: FAIL macro models, done %b, %0d failed", macro_done, macro_failures);
    end

    if (failures == 0) begin
      $display("gls-xstart: PASS, %0d checks", checks);
    end else begin
      $display("gls-xstart: FAIL, %0d of %0d checks failed", failures, checks);
    end
    $finish;
  end
endmodule
