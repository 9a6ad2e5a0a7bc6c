// Rotuma-OFA top-level testbench

module rtm_tb #(
    parameter integer CHAINS  = 1,
    parameter integer STAGES  = 32,
    parameter integer LINE_W  = 960,
    parameter integer CHAIN_W = 960,
    parameter integer SPAD_EN = 1,
    parameter integer SPAD_KIB = 512,
    parameter integer POST_EN = 1,
    parameter integer TRI_EN  = 1
);
  import rtm_tb_pkg::*;
  import rtm_top_tests_pkg::*;

  // Coverage data of a run that ends in $fatal
  import "DPI-C" function void rtm_coverage_save();

  logic clk = 1'b0;

  rtm_sys_if sys (.clk(clk));
  rtm_apb_if apb (.clk(clk));
  rtm_axi_if axi (.clk(clk));

  // Generate the clock
  always #1 clk = ~clk;

  // A synthesized netlist has its build fixed and takes no parameters
  rtm_top
`ifndef RTM_NETLIST
  #(
      .CHAINS (CHAINS),
      .STAGES (STAGES),
      .LINE_W (LINE_W),
      .CHAIN_W(CHAIN_W),
      .SPAD_EN(SPAD_EN),
      .SPAD_KIB(SPAD_KIB),
      .POST_EN(POST_EN),
      .TRI_EN (TRI_EN)
  )
`endif
  u_dut (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .s_apb_psel   (apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite (apb.pwrite),
      .s_apb_paddr  (apb.paddr),
      .s_apb_pwdata (apb.pwdata),
      .s_apb_pstrb  (apb.pstrb),
      .s_apb_pprot  (apb.pprot),
      .s_apb_prdata (apb.prdata),
      .s_apb_pready (apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awlock (axi.awlock),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot (axi.awprot),
      .m_axi_awqos  (axi.awqos),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arlock (axi.arlock),
      .m_axi_arcache(axi.arcache),
      .m_axi_arprot (axi.arprot),
      .m_axi_arqos  (axi.arqos),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready),
      .irq          (sys.irq)
  );

  // Tap the queue handshakes between registers and sequencer, the pass
  // launches and ends between sequencer and DMA, and the context status of
  // the sequencer. The netlist
  // splits the nets of the top into bits, so there the sequencer's ports are
  // read. The casts keep a top with one context in the build.
`ifdef RTM_NETLIST
  assign sys.desc_fire = 2'(u_dut.u_seq.s_desc_valid & u_dut.u_seq.s_desc_ready);
  assign sys.desc_data = 1166'(u_dut.u_seq.s_desc_data);
  assign sys.cmpl_fire = 2'(u_dut.u_seq.m_cmpl_valid & u_dut.u_seq.m_cmpl_ready);
  assign sys.cmpl_data = 576'(u_dut.u_seq.m_cmpl_data);
  assign sys.pass_start = u_dut.u_seq.pass_start;
  assign sys.ch_cmd_valid = u_dut.u_seq.ch_cmd_valid;
  assign sys.ch_busy = 11'(u_dut.u_seq.ch_busy);
  assign sys.dma_copy = u_dut.u_seq.dma_copy;
  assign sys.run_ctx = u_dut.u_seq.run_ctx;
  assign sys.preempted = 2'(u_dut.u_seq.preempted);
`else
  assign sys.desc_fire = 2'(u_dut.desc_valid & u_dut.desc_ready);
  assign sys.desc_data = 1166'(u_dut.desc_data);
  assign sys.cmpl_fire = 2'(u_dut.cmpl_valid & u_dut.cmpl_ready);
  assign sys.cmpl_data = 576'(u_dut.cmpl_data);
  assign sys.pass_start = u_dut.pass_start;
  assign sys.ch_cmd_valid = u_dut.ch_cmd_valid;
  assign sys.ch_busy = 11'(u_dut.ch_busy);
  assign sys.dma_copy = u_dut.dma_copy;
  assign sys.run_ctx = u_dut.seq_run_ctx;
  assign sys.preempted = 2'(u_dut.seq_preempted);
`endif

  // Count cycles and report progress of long runs
  initial sys.cycle = 0;
  always @(posedge clk) begin
    sys.cycle <= sys.cycle + 1;
    if (sys.cycle % 1_000_000 == 0 && sys.cycle != 0)
      rtm_report::note($sformatf("cycle %0d, %0d checks passed, %0d failed", sys.cycle,
                                 rtm_report::passed, rtm_report::failed));
  end

  // No port may take a transfer after an edge that samples reset. The ports are checked at the
  // next edge whatever rst_n is then, so that a reset of one clock is checked as well.
  logic reset_edge_seen = 1'b0;
  logic reset_violation = 1'b0;
  logic reset_violation_now;
  always @(posedge clk) begin
    reset_violation_now = reset_violation;
    if (reset_edge_seen) begin
      if (apb.pready !== 1'b0 || axi.arvalid !== 1'b0 || axi.awvalid !== 1'b0 ||
          axi.wvalid !== 1'b0 || axi.rready !== 1'b0 || axi.bready !== 1'b0 || sys.irq !== 1'b0) begin
        if (!reset_violation)
          rtm_report::fail($sformatf(
              "after a reset edge PREADY %b ARVALID %b AWVALID %b WVALID %b RREADY %b BREADY %b irq %b",
              apb.pready, axi.arvalid, axi.awvalid, axi.wvalid, axi.rready, axi.bready, sys.irq));
        reset_violation_now = 1'b1;
      end
    end

    // Report once the first edge out of reset has been checked
    if (sys.rst_n !== 1'b1) begin
      reset_edge_seen <= 1'b1;
      reset_violation <= reset_violation_now;
    end else if (reset_edge_seen) begin
      rtm_report::check(!reset_violation_now, "every port held off during reset");
      reset_edge_seen <= 1'b0;
      reset_violation <= 1'b0;
    end
  end

  // Run the selected test
  rtm_env  env;
  rtm_test test;
  string   test_name;
  int      seed = 1;
  longint  timeout = 3_000_000;

  initial begin
    sys.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TIMEOUT=%d", timeout));
    void'($urandom(seed));
    $display("rtm_tb: test %s, seed %0d, build CHAINS=%0d STAGES=%0d LINE_W=%0d CHAIN_W=%0d SPAD_EN=%0d SPAD_KIB=%0d POST_EN=%0d TRI_EN=%0d",
             test_name, seed, CHAINS, STAGES, LINE_W, CHAIN_W, SPAD_EN, SPAD_KIB, POST_EN, TRI_EN);

    env = new(sys, apb, axi, STAGES, LINE_W, CHAIN_W, SPAD_EN != 0, SPAD_KIB, POST_EN != 0,
              TRI_EN != 0, CHAINS);
    test = create_test(test_name, env);
    if (test == null) begin
      rtm_report::fail($sformatf("unknown test '%s' (+TEST=name)", test_name));
      void'(rtm_report::summary());
      $fatal(1, "no such test");
    end

    env.start();
    env.reset_block(test.power_up_cycles);
    test.run();
    env.check_build();
    foreach (env.sbs[c]) env.sbs[c].final_checks();
    env.ctx_mon.final_checks();

    if (rtm_report::summary()) begin
      $finish;
    end else begin
      rtm_coverage_save();
      $fatal(1, "test %s failed", test_name);
    end
  end

  // Fail a hung test
  initial begin
    wait (sys.cycle >= 64'(timeout));
    rtm_report::fail($sformatf("watchdog: test %s still running after %0d cycles", test_name,
                               timeout));
    void'(rtm_report::summary());
    rtm_coverage_save();
    $fatal(1, "watchdog expired");
  end
endmodule
