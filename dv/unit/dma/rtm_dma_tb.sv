// DMA unit testbench

module rtm_dma_tb #(
    parameter int SPAD_EN = 1,
    parameter int CHAINS  = 2
);

  import rtm_dma_tb_pkg::*;

  localparam int MAX_WR_OUT = 16;
  localparam longint CASE_CYCLES = 400000;
  localparam longint TOTAL_CYCLES = 4000000;
  localparam int ROUNDS = 8;
  localparam real MIN_RATE = 0.9;
  localparam real MIN_LONG_RATE = 0.25;
  localparam int SLICED_LAST = 3;
  localparam int UNSLICED = 4;
  localparam longint SLICE_LATENCY = 1;
  localparam int LONG_LATENCY = 200;
  localparam int SOLVE_STALL = 30;
  localparam real SOLVE_USED = 0.98;
  localparam longint RD_LAG = 1;
  localparam longint WR_LAG = 2;
  localparam longint ERR_LAG = 2;
  localparam longint SPAD_WR_LAG = 1;

  localparam int IDLE = 0;
  localparam int RUNNING = 1;
  localparam int FINISHING = 2;
  localparam int COPYING = 3;

  bit clk;
  always #5 clk = ~clk;

  // DUT connections
  logic          rst_n;
  logic          cmd_valid;
  logic [   3:0] cmd_channel;
  logic [  31:0] cmd_base;
  logic [  15:0] cmd_row_bytes;
  logic [  11:0] cmd_rows;
  logic [  31:0] cmd_stride;
  logic          cmd_target;
  logic [  10:0] ch_busy;
  logic          abort;
  logic          clear;
  logic          count_clear;
  logic          copy;
  logic          id_context;
  logic          drained;
  logic          err_valid;
  logic [   3:0] err_channel;
  logic [  31:0] err_addr;
  logic [   1:0] err_resp;
  logic [   1:0] stray_pulse;
  logic [  31:0] rd_bytes;
  logic [  31:0] wr_bytes;
  logic [  15:0] cfg_attr;
  logic [   5:0] m_rd_valid;
  logic [   5:0] m_rd_ready;
  logic [1535:0] m_rd_data;
  logic [   5:0] m_rd_eol;
  logic [   5:0] m_rd_eof;
  logic [   4:0] s_wr_valid;
  logic [   4:0] s_wr_ready;
  logic [1279:0] s_wr_data;
  logic [   4:0] s_wr_eol;
  logic [   4:0] s_wr_eof;
  logic [   4:0] m_axi_awid;
  logic [  31:0] m_axi_awaddr;
  logic [   7:0] m_axi_awlen;
  logic [   2:0] m_axi_awsize;
  logic [   1:0] m_axi_awburst;
  logic          m_axi_awlock;
  logic [   3:0] m_axi_awcache;
  logic [   2:0] m_axi_awprot;
  logic [   3:0] m_axi_awqos;
  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic [ 255:0] m_axi_wdata;
  logic [  31:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic [   4:0] m_axi_bid;
  logic [   1:0] m_axi_bresp;
  logic          m_axi_bvalid;
  logic          m_axi_bready;
  logic [   4:0] m_axi_arid;
  logic [  31:0] m_axi_araddr;
  logic [   7:0] m_axi_arlen;
  logic [   2:0] m_axi_arsize;
  logic [   1:0] m_axi_arburst;
  logic          m_axi_arlock;
  logic [   3:0] m_axi_arcache;
  logic [   2:0] m_axi_arprot;
  logic [   3:0] m_axi_arqos;
  logic          m_axi_arvalid;
  logic          m_axi_arready;
  logic [   4:0] m_axi_rid;
  logic [ 255:0] m_axi_rdata;
  logic [   1:0] m_axi_rresp;
  logic          m_axi_rlast;
  logic          m_axi_rvalid;
  logic          m_axi_rready;
  logic [   5:0] m_spad_rd_valid;
  logic [   5:0] m_spad_rd_ready;
  logic [  83:0] m_spad_rd_addr;
  logic [   5:0] m_spad_rd_resp;
  logic [1535:0] m_spad_rd_data;
  logic [   4:0] m_spad_wr_valid;
  logic [   4:0] m_spad_wr_ready;
  logic [  69:0] m_spad_wr_addr;
  logic [1279:0] m_spad_wr_data;

  rtm_dma #(
      .CHAINS    (CHAINS),
      .MAX_WR_OUT(MAX_WR_OUT),
      .SPAD_EN   (SPAD_EN)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (cmd_valid),
      .cmd_channel    (cmd_channel),
      .cmd_base       (cmd_base),
      .cmd_row_bytes  (cmd_row_bytes),
      .cmd_rows       (cmd_rows),
      .cmd_stride     (cmd_stride),
      .cmd_target     (cmd_target),
      .ch_busy        (ch_busy),
      .abort          (abort),
      .clear          (clear),
      .count_clear    (count_clear),
      .copy           (copy),
      .id_context     (id_context),
      .drained        (drained),
      .err_valid      (err_valid),
      .err_channel    (err_channel),
      .err_addr       (err_addr),
      .err_resp       (err_resp),
      .stray_pulse    (stray_pulse),
      .rd_bytes       (rd_bytes),
      .wr_bytes       (wr_bytes),
      .cfg_attr       (cfg_attr),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_data      (m_rd_data),
      .m_rd_eol       (m_rd_eol),
      .m_rd_eof       (m_rd_eof),
      .s_wr_valid     (s_wr_valid),
      .s_wr_ready     (s_wr_ready),
      .s_wr_data      (s_wr_data),
      .s_wr_eol       (s_wr_eol),
      .s_wr_eof       (s_wr_eof),
      .m_spad_rd_valid(m_spad_rd_valid),
      .m_spad_rd_ready(m_spad_rd_ready),
      .m_spad_rd_addr (m_spad_rd_addr),
      .m_spad_rd_resp (m_spad_rd_resp),
      .m_spad_rd_data (m_spad_rd_data),
      .m_spad_wr_valid(m_spad_wr_valid),
      .m_spad_wr_ready(m_spad_wr_ready),
      .m_spad_wr_addr (m_spad_wr_addr),
      .m_spad_wr_data (m_spad_wr_data),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

  // Testbench state
  rtm_dma_rng rng;
  rtm_dma_mem mem;
  rtm_dma_spad spad;
  rtm_dma_consumer consumer[NUM_RD];
  rtm_dma_producer producer[NUM_WR];
  rtm_dma_desc cmd_q[$];
  longint cycle_count = 0;
  longint case_start = 0;
  longint reset_release = -1;
  longint stray_seen[2] = '{0, 0};
  longint err_fired = -1;
  longint abort_cycle = -1;
  bit chan_spad[NUM_CH];
  bit chan_copy[NUM_CH];
  bit copy_level = 0;
  bit copy_intrude = 0;
  beat_t intruder[2];
  bit context_level = 0;
  int spad_next_free;
  string case_list[$];
  bit case_matched[string];
  bit reset_request = 0;
  bit release_request = 0;
  bit abort_request = 0;
  bit clear_request = 0;
  bit count_clear_request = 0;
  int busy_state[NUM_CH];
  longint busy_from[NUM_CH];
  longint busy_until[NUM_CH];
  bit [31:0] next_free;
  int passed = 0;
  int failed = 0;
  bit pair_du_g = 0;
  longint aw_id_seen[32];
  int case_fail_base;
  string case_name;

  // Advance one clock: step the models at the falling edge and drive the next inputs
  task automatic cycle();
    rtm_dma_desc d;
    @(negedge clk);
    cycle_count++;
    if (cycle_count > TOTAL_CYCLES) begin
      fail("global cycle watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
    mem.now = cycle_count;

    // Sample the manager side
    mem.ar_valid = m_axi_arvalid;
    mem.ar_id = m_axi_arid;
    mem.ar_addr = m_axi_araddr;
    mem.ar_len = m_axi_arlen;
    mem.ar_size = m_axi_arsize;
    mem.ar_burst = m_axi_arburst;
    mem.ar_lock = m_axi_arlock;
    mem.ar_cache = m_axi_arcache;
    mem.ar_prot = m_axi_arprot;
    mem.ar_qos = m_axi_arqos;
    mem.aw_valid = m_axi_awvalid;
    mem.aw_id = m_axi_awid;
    mem.aw_addr = m_axi_awaddr;
    mem.aw_len = m_axi_awlen;
    mem.aw_size = m_axi_awsize;
    mem.aw_burst = m_axi_awburst;
    mem.aw_lock = m_axi_awlock;
    mem.aw_cache = m_axi_awcache;
    mem.aw_prot = m_axi_awprot;
    mem.aw_qos = m_axi_awqos;
    mem.w_valid = m_axi_wvalid;
    mem.w_data = m_axi_wdata;
    mem.w_strb = m_axi_wstrb;
    mem.w_last = m_axi_wlast;
    mem.r_ready = m_axi_rready;
    mem.b_ready = m_axi_bready;
    mem.attr = cfg_attr;

    spad.now = cycle_count;
    spad.rd_valid = m_spad_rd_valid;
    spad.wr_valid = m_spad_wr_valid;
    for (int c = 0; c < NUM_RD; c++) spad.rd_addr[c] = m_spad_rd_addr[c*14+:14];
    for (int w = 0; w < NUM_WR; w++) begin
      spad.wr_addr[w] = m_spad_wr_addr[w*14+:14];
      spad.wr_data[w] = m_spad_wr_data[w*256+:256];
    end

    // Count AW handshakes per ID
    if (m_axi_awvalid === 1'b1 && mem.aw_ready) aw_id_seen[m_axi_awid]++;

    // Take du and G in step, as the two unpackers of a SOLVE pass do: a du beat holds eight
    // pixels and a G beat four
    consumer[COPY_FLOW_RD].hold = pair_du_g &&
        (8 * consumer[COPY_FLOW_RD].beats > 4 * consumer[COPY_BLOCK_RD].beats);
    consumer[COPY_BLOCK_RD].hold = pair_du_g &&
        (4 * consumer[COPY_BLOCK_RD].beats > 8 * consumer[COPY_FLOW_RD].beats);

    // Step the subordinate, scratchpad, consumers and producers
    mem.step();
    spad.step();
    for (int c = 0; c < NUM_RD; c++)
      consumer[c].step(m_rd_valid[c], m_rd_data[c*256+:256], m_rd_eol[c], m_rd_eof[c], cycle_count);
    for (int w = 0; w < NUM_WR; w++) producer[w].step(s_wr_ready[w]);

    check_cycle();

    // Drive the next inputs
    m_axi_arready = mem.ar_ready;
    m_axi_awready = mem.aw_ready;
    m_axi_wready = mem.w_ready;
    m_axi_rvalid = mem.r_valid;
    m_axi_rid = mem.r_id;
    m_axi_rdata = mem.r_data;
    m_axi_rresp = mem.r_resp;
    m_axi_rlast = mem.r_last;
    m_axi_bvalid = mem.b_valid;
    m_axi_bid = mem.b_id;
    m_axi_bresp = mem.b_resp;
    m_spad_rd_ready = spad.rd_ready;
    m_spad_rd_resp = spad.rd_resp;
    for (int c = 0; c < NUM_RD; c++) m_spad_rd_data[c*256+:256] = spad.rd_data[c];
    m_spad_wr_ready = spad.wr_ready;
    for (int c = 0; c < NUM_RD; c++) m_rd_ready[c] = consumer[c].ready;
    for (int w = 0; w < NUM_WR; w++) begin
      s_wr_valid[w] = producer[w].valid;
      s_wr_data[w*256+:256] = producer[w].data;
      s_wr_eol[w] = producer[w].eol;
      s_wr_eof[w] = producer[w].eof;
    end

    // Offer a beat of the datapath on each copy target, held from the cycle after copy rises
    // to the cycle it falls. Neither may ever be taken.
    if (copy_intrude && copy_level && copy) begin
      for (int w = 0; w < 2; w++) begin
        s_wr_valid[w] = 1;
        s_wr_data[w*256+:256] = intruder[w];
      end
    end
    copy = copy_level;
    id_context = context_level;
    mem.run_ctx = context_level;

    // Apply requests queued by the test
    if (reset_request) begin
      rst_n = 0;
      reset_request = 0;
      reset_release = -1;
    end
    if (release_request) begin
      rst_n = 1;
      release_request = 0;
      reset_release = cycle_count;
    end
    abort = abort_request;
    if (abort_request) abort_cycle = cycle_count;
    clear = clear_request;
    count_clear = count_clear_request;
    abort_request = 0;
    count_clear_request = 0;
    if (clear_request) begin
      clear_request = 0;
      abort_cycle   = -1;
      for (int c = 0; c < NUM_CH; c++) begin
        busy_state[c] = IDLE;
        busy_from[c]  = cycle_count;
      end
    end
    cmd_valid = 0;
    d = null;
    if (cmd_q.size() != 0) d = cmd_q.pop_front();
    if (d != null) begin
      cmd_valid = 1;
      cmd_channel = d.channel[3:0];
      cmd_base = d.base;
      cmd_row_bytes = d.row_bytes[15:0];
      cmd_rows = d.rows[11:0];
      cmd_stride = d.stride;
      cmd_target = d.target;
      chan_spad[d.channel] = d.target;
      chan_copy[d.channel] = d.copy;
      if (d.target) begin
        spad.start(d);
        mem.desc[d.channel] = null;
      end else begin
        mem.start(d);
      end
      if (d.copy) begin
        if (d.channel < NUM_RD) consumer[d.channel].reset();
        else producer[d.channel-FIRST_WR].reset();
        if (d.channel >= FIRST_WR) expect_copy(d);
      end else if (d.channel < NUM_RD) begin
        consumer[d.channel].start(d);
      end else begin
        producer[d.channel-FIRST_WR].start(d);
      end
      busy_state[d.channel] = (d.copy && d.channel < NUM_RD) ? COPYING : RUNNING;
      busy_from[d.channel]  = cycle_count;
    end
  endtask

  // Per-cycle checks against the testbench's own bookkeeping
  task automatic check_cycle();
    if (rst_n !== 1'b1 && (m_spad_rd_valid !== 6'd0 || m_spad_wr_valid !== 5'd0))
      fail($sformatf("scratchpad request in reset at cycle %0d", cycle_count));
    if (rst_n !== 1'b1 || reset_release < 0) return;

    // No scratchpad request after an abort until clear
    if (abort_cycle >= 0 && cycle_count > abort_cycle &&
        (m_spad_rd_valid !== 6'd0 || m_spad_wr_valid !== 5'd0))
      fail($sformatf("scratchpad request at cycle %0d after the abort", cycle_count));

    // Drained only once every accepted scratchpad read has returned
    if (drained === 1'b1 && spad.in_flight_before(cycle_count) != 0)
      fail($sformatf("drained at cycle %0d with scratchpad reads in flight", cycle_count));

    if (cycle_count > reset_release && (m_axi_rready !== 1'b1 || m_axi_bready !== 1'b1))
      fail($sformatf("RREADY or BREADY low at cycle %0d", cycle_count));

    for (int k = 0; k < 2; k++) if (stray_pulse[k] === 1'b1) stray_seen[k]++;

    // While copy is set the datapath sees no beat on RD4 and RD5 and no ready on WR0 and WR1
    if (copy === 1'b1 && (m_rd_valid[5:4] !== 2'b00 || s_wr_ready[1:0] !== 2'b00))
      fail($sformatf(
           "copy set at cycle %0d with m_rd_valid %b or s_wr_ready %b open to the datapath",
           cycle_count,
           m_rd_valid,
           s_wr_ready
           ));

    // Nothing outstanding in the DUT means nothing outstanding in memory
    if (drained === 1'b1 && (!mem.quiet() || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid))
      fail($sformatf("drained at cycle %0d with bursts still in the memory model", cycle_count));

    // First error appears exactly after its response
    if (mem.err_fired_cycle >= 0 && err_fired < 0) err_fired = mem.err_fired_cycle;
    if (err_valid === 1'b1 && (err_fired < 0 || cycle_count < err_fired + ERR_LAG))
      fail($sformatf("err_valid at cycle %0d before any error response", cycle_count));
    if (err_fired >= 0 && cycle_count == err_fired + ERR_LAG && err_valid !== 1'b1)
      fail($sformatf("err_valid missing at cycle %0d", cycle_count));

    // Channel busy from command to last beat or last response
    for (int c = 0; c < NUM_CH; c++) begin
      if (busy_state[c] == RUNNING) begin
        if (c < NUM_RD && consumer[c].done) begin
          busy_state[c] = FINISHING;
          busy_until[c] = consumer[c].eof_cycle + RD_LAG;
        end
        if (c >= FIRST_WR && chan_spad[c] && spad.write_done_cycle[c-FIRST_WR] >= 0) begin
          busy_state[c] = FINISHING;
          busy_until[c] = spad.write_done_cycle[c-FIRST_WR] + SPAD_WR_LAG;
        end
        if (c >= FIRST_WR && !chan_spad[c] && mem.write_done_cycle[c-FIRST_WR] >= 0) begin
          busy_state[c] = FINISHING;
          busy_until[c] = mem.write_done_cycle[c-FIRST_WR] + WR_LAG;
        end
      end
      if (busy_state[c] == FINISHING && cycle_count >= busy_until[c]) busy_state[c] = IDLE;

      // A read channel feeding the copy path is idle once its last beat has left it
      if (busy_state[c] == COPYING) begin
        if (cycle_count == busy_from[c] + 1 && ch_busy[c] !== 1'b1)
          fail($sformatf("ch_busy[%0d] low after its copy command at cycle %0d", c, cycle_count));
        if (cycle_count > busy_from[c] && ch_busy[c] === 1'b0) busy_state[c] = IDLE;
        continue;
      end
      if (cycle_count > busy_from[c]) begin
        if (busy_state[c] == IDLE && ch_busy[c] !== 1'b0)
          fail($sformatf("ch_busy[%0d] high while idle at cycle %0d", c, cycle_count));
        if (busy_state[c] != IDLE && ch_busy[c] !== 1'b1)
          fail($sformatf("ch_busy[%0d] low before completion at cycle %0d", c, cycle_count));
      end
    end
  endtask

  task automatic run_cycles(int n);
    for (int i = 0; i < n; i++) cycle();
  endtask

  // Reset the DUT and the memory model together
  task automatic reset_all(int cycles);
    reset_request = 1;
    cmd_q.delete();
    cycle();
    mem.reset();
    spad.reset();
    abort_cycle = -1;
    for (int c = 0; c < NUM_RD; c++) consumer[c].reset();
    for (int w = 0; w < NUM_WR; w++) producer[w].reset();
    for (int c = 0; c < NUM_CH; c++) begin
      busy_state[c] = IDLE;
      busy_from[c]  = cycle_count + 1;
    end
    err_fired  = -1;
    stray_seen = '{0, 0};
    run_cycles(cycles);
    release_request = 1;
  endtask

  function automatic bit [31:0] alloc(int bytes);
    bit [31:0] base;
    if (rng.chance(30)) begin
      // Start shortly before a page end, never below the free space
      base = ((next_free + PAGE_BYTES) & ~32'(PAGE_BYTES - 1)) - 32 * rng.range(1, 24);
      if (base < next_free) base += PAGE_BYTES;
    end else begin
      base = ((next_free + 31) & ~32'd31) + 32 * rng.range(0, 127);
    end
    next_free = base + bytes + 32 * rng.range(1, 8);
    return base;
  endfunction

  function automatic rtm_dma_desc random_desc(int channel, int max_row_bytes, int max_rows);
    rtm_dma_desc d = new;
    d.channel = channel;
    if (rng.chance(25)) d.row_bytes = 32 * rng.range(1, max_row_bytes / 32);
    else d.row_bytes = rng.range(1, max_row_bytes);
    d.rows   = rng.range(1, max_rows);
    d.stride = 32 * (d.beats_per_row() + rng.range(0, 3));
    d.base   = alloc(d.rows * d.stride);
    return d;
  endfunction

  function automatic rtm_dma_desc fixed_desc(int channel, int row_bytes, int rows);
    rtm_dma_desc d = new;
    d.channel = channel;
    d.row_bytes = row_bytes;
    d.rows = rows;
    d.stride = 32 * (d.beats_per_row() + 1);
    d.base = alloc(d.rows * d.stride);
    return d;
  endfunction

  // Done once the stream or the responses are complete and ch_busy has had time to fall
  function automatic bit channel_done(int c);
    if (busy_state[c] != IDLE) return 0;
    if (chan_copy[c] && c < NUM_RD) return 1;
    if (chan_copy[c] && chan_spad[c]) return spad.write_done_cycle[c-FIRST_WR] >= 0;
    if (chan_copy[c]) return mem.write_done_cycle[c-FIRST_WR] >= 0;
    if (c < NUM_RD) return consumer[c].done;
    if (chan_spad[c]) return producer[c-FIRST_WR].done && spad.write_done_cycle[c-FIRST_WR] >= 0;
    return producer[c-FIRST_WR].done && mem.write_done_cycle[c-FIRST_WR] >= 0;
  endfunction

  // Wait for a set of channels, failing the case if the watchdog expires
  task automatic wait_channels(bit [NUM_CH-1:0] channels, longint limit);
    longint start = cycle_count;
    bit all_done;
    do begin
      cycle();
      all_done = (cmd_q.size() == 0);
      for (int c = 0; c < NUM_CH; c++) if (channels[c] && !channel_done(c)) all_done = 0;
      if (cycle_count - start > limit) begin
        fail($sformatf("watchdog: channels %b not done after %0d cycles", channels, limit));
        return;
      end
    end while (!all_done);
  endtask

  task automatic wait_drained(longint limit);
    longint start = cycle_count;
    while (drained !== 1'b1) begin
      cycle();
      if (cycle_count - start > limit) begin
        fail($sformatf("watchdog: not drained after %0d cycles", limit));
        return;
      end
    end
  endtask

  // Byte counters against the memory model's own tally
  task automatic check_counters();
    run_cycles(4);
    if (rd_bytes !== 32'(mem.r_beats * BEAT_BYTES))
      fail($sformatf("rd_bytes %0d, memory returned %0d beats", rd_bytes, mem.r_beats));
    if (wr_bytes !== 32'(mem.w_bytes))
      fail($sformatf("wr_bytes %0d, memory took %0d strobed bytes", wr_bytes, mem.w_bytes));
    for (int k = 0; k < 2; k++) begin
      if (stray_seen[k] != mem.stray_cycles_ctx[k])
        fail($sformatf(
             "stray_pulse[%0d] high %0d cycles, %0d stray cycles of context %0d injected",
             k,
             stray_seen[k],
             mem.stray_cycles_ctx[k],
             k
             ));
    end
  endtask

  // Start transfers on a random set of channels and check them to the end
  task automatic random_round(bit [NUM_CH-1:0] allowed, int count, int max_row_bytes, int max_rows);
    bit [NUM_CH-1:0] chosen = '0;
    int tries = 0;
    while ($countones(
        chosen
    ) < count && tries < 100) begin
      bit [3:0] pick = 4'(rng.range(0, NUM_CH - 1));
      if (allowed[pick]) chosen[pick] = 1;
      tries++;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (chosen[c]) begin
        rtm_dma_desc d = random_desc(c, max_row_bytes, max_rows);
        $display("  start %s", d.image());
        repeat (rng.range(0, 3)) cmd_q.push_back(null);
        cmd_q.push_back(d);
      end
    end
    wait_channels(chosen, CASE_CYCLES);
  endtask

  task automatic begin_case(string name);
    case_name = name;
    case_fail_base = fail_count;
    case_start = cycle_count;
    $display("case %s: started at cycle %0d", name, cycle_count);
  endtask

  task automatic end_case();
    if (fail_count == case_fail_base) begin
      passed++;
      $display("case %s: passed (%0d cycles)", case_name, cycle_count - case_start);
    end else begin
      failed++;
      $display("case %s: FAILED (%0d errors)", case_name, fail_count - case_fail_base);
    end
  endtask

  function automatic void set_traffic(int stall, int max_latency, int ready);
    mem.ar_stall = stall;
    mem.aw_stall = stall;
    mem.w_stall = stall;
    mem.r_stall = stall;
    mem.b_stall = stall;
    mem.min_latency = 1;
    mem.max_latency = max_latency;
    for (int c = 0; c < NUM_RD; c++) consumer[c].ready_percent = ready;
    for (int w = 0; w < NUM_WR; w++) producer[w].valid_percent = ready;
  endfunction

  // Random traffic on several channels at once
  task automatic case_random(string name, int stall, int max_latency, int ready, int max_row_bytes);
    begin_case(name);
    set_traffic(stall, max_latency, ready);
    cfg_attr = 16'(rng.next()) & 16'h7F7F;
    reset_all(3);
    for (int r = 0; r < ROUNDS; r++) begin
      $display("  round %0d", r);
      if (r == ROUNDS - 1) begin
        check_counters();
        clear_counters();
      end
      context_level = rng.chance(50);
      random_round('1, rng.range(3, 7), max_row_bytes, 20);
      mem.check_writes(1);
    end
    check_counters();
    context_level = 0;
    end_case();
  endtask

  // Zero both byte counters between transfers
  task automatic clear_counters();
    count_clear_request = 1;
    cycle();
    mem.r_beats = 0;
    mem.w_bytes = 0;
    cycle();
    if (rd_bytes !== 32'd0 || wr_bytes !== 32'd0)
      fail($sformatf("count_clear left rd_bytes %0d wr_bytes %0d", rd_bytes, wr_bytes));
  endtask

  // Error response on R or B while other channels are in flight
  task automatic case_error(string name, bit on_read, int id, int nth, bit row_end, int beat,
                            bit [1:0] resp, bit [NUM_CH-1:0] later);
    bit [NUM_CH-1:0] others = '0;
    longint ar_mark;
    longint aw_mark;
    rtm_dma_desc d;
    begin_case(name);
    set_traffic(20, 24, 70);
    cfg_attr = 16'h0303;
    reset_all(3);
    // Optional later errors, held back by the memory until the first one is out
    mem.later_errors = later;
    if (on_read) begin
      mem.inject_rd_id = id;
      mem.inject_rd_nth = nth;
      mem.inject_rd_row_end = row_end;
      mem.inject_rd_beat = beat;
      mem.inject_rd_resp = resp;
    end else begin
      mem.inject_wr_id = id;
      mem.inject_wr_nth = nth;
      mem.inject_wr_row_end = row_end;
      mem.inject_wr_resp = resp;
    end
    run_cycles(1);
    d = fixed_desc(id, 1500 + 32 * rng.range(0, 40) + rng.range(0, 31), 6);
    $display("  target %s", d.image());
    cmd_q.push_back(d);
    for (int c = 0; c < NUM_CH; c++) begin
      if (later[c]) begin
        rtm_dma_desc o = fixed_desc(c, 2000, 4);
        $display("  later error target %s", o.image());
        cmd_q.push_back(o);
        others[c] = 1;
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (c != id && !others[c] && $countones(others) < 4 && rng.chance(50)) begin
        rtm_dma_desc o = random_desc(c, 3000, 12);
        $display("  start %s", o.image());
        cmd_q.push_back(o);
        others[c] = 1;
      end
    end

    // Wait for the error to be reported
    begin
      longint start = cycle_count;
      while (err_valid !== 1'b1 && cycle_count - start < CASE_CYCLES) cycle();
    end
    if (err_valid !== 1'b1 || mem.first_err_id < 0) begin
      fail("error response never reported");
    end else begin
      if (mem.first_err_id != id)
        fail($sformatf("first error response came from id %0d, not the target", mem.first_err_id));
      if (err_channel !== 4'(mem.first_err_id))
        fail($sformatf("err_channel %0d, expected %0d", err_channel, mem.first_err_id));
      if (err_addr !== mem.first_err_addr)
        fail($sformatf("err_addr %h, expected %h", err_addr, mem.first_err_addr));
      if (err_resp !== mem.first_err_resp)
        fail($sformatf("err_resp %0d, expected %0d", err_resp, mem.first_err_resp));
      $display("  error reported: channel %0d addr %h resp %0d", err_channel, err_addr, err_resp);
    end
    ar_mark = mem.ar_fires;
    aw_mark = mem.aw_fires;
    $display("  %0d read and %0d write bursts in flight", mem.read_q.size(),
             mem.aw_q.size() + mem.b_q.size());
    wait_drained(CASE_CYCLES);
    run_cycles(50);
    if (mem.later_hit != later)
      fail($sformatf("later errors reached %b of %b", mem.later_hit, later));
    if (err_channel !== 4'(id) || err_addr !== mem.first_err_addr)
      fail($sformatf(
           "error fields changed after later responses: channel %0d addr %h", err_channel, err_addr
           ));

    // Beats behind the error never reach a stream
    for (int c = 0; c < NUM_RD; c++) begin
      if (consumer[c].beats > mem.r_beats_at_error[c])
        fail($sformatf(
             "read stream %0d took %0d beats, only %0d arrived before the error",
             c,
             consumer[c].beats,
             mem.r_beats_at_error[c]
             ));
    end
    finish_halt(ar_mark, aw_mark, 1);
    end_case();
  endtask

  // After an error or abort: drain, check, clear and run a clean transfer
  task automatic finish_halt(longint ar_mark, longint aw_mark, bit expect_error);
    wait_drained(CASE_CYCLES);
    run_cycles(50);
    if (drained !== 1'b1) fail("drained fell while halted");
    if (!mem.quiet()) fail("memory model still holds bursts after drained");
    if (mem.ar_fires > ar_mark + 2 || mem.aw_fires > aw_mark + 2)
      fail($sformatf(
           "new requests after halt: AR %0d->%0d AW %0d->%0d",
           ar_mark,
           mem.ar_fires,
           aw_mark,
           mem.aw_fires
           ));
    if (err_valid !== expect_error) fail($sformatf("err_valid %0d after drain", err_valid));
    mem.check_writes(0);
    for (int w = 0; w < NUM_WR; w++) producer[w].reset();
    check_counters();

    // Clear, then a complete transfer must work
    clear_request = 1;
    cycle();
    cycle();
    if (err_valid !== 1'b0) fail("err_valid still set after clear");
    if (ch_busy !== '0) fail($sformatf("ch_busy %b after clear", ch_busy));
    for (int c = 0; c < NUM_RD; c++) consumer[c].reset();
    mem.reset();
    mem.written.delete();
    mem.expected.delete();
    err_fired = -1;
    stray_seen = '{0, 0};
    count_clear_request = 1;
    run_cycles(2);
    random_round('1, 3, 3000, 8);
    mem.check_writes(1);
    check_counters();
  endtask

  // Abort with reads in flight
  task automatic case_abort();
    longint ar_mark;
    longint aw_mark;
    longint beats_at_abort[NUM_RD];
    begin_case("abort_reads_in_flight");
    set_traffic(15, 40, 60);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int c = 0; c < 5; c++) cmd_q.push_back(fixed_desc(c, 2048 + rng.range(0, 900), 16));
    cmd_q.push_back(fixed_desc(7, 2500, 10));
    run_cycles(300);
    if (mem.read_q.size() == 0) fail("no reads in flight at the abort");
    $display("  abort with %0d read bursts in flight", mem.read_q.size());
    abort_request = 1;
    cycle();
    for (int c = 0; c < NUM_RD; c++) beats_at_abort[c] = mem.r_beats_id[c];
    cycle();
    ar_mark = mem.ar_fires;
    aw_mark = mem.aw_fires;
    wait_drained(CASE_CYCLES);
    run_cycles(50);

    // Beats after the abort are dropped
    for (int c = 0; c < NUM_RD; c++) begin
      if (consumer[c].beats > beats_at_abort[c])
        fail($sformatf(
             "read stream %0d took %0d beats, only %0d arrived before the abort",
             c,
             consumer[c].beats,
             beats_at_abort[c]
             ));
    end
    if (consumer[0].done && consumer[1].done && consumer[2].done)
      fail("reads completed before the abort took effect");
    finish_halt(ar_mark, aw_mark, 0);
    end_case();
  endtask

  // Stray responses between real traffic
  task automatic case_stray();
    begin_case("stray_responses");
    set_traffic(20, 16, 70);
    cfg_attr = 16'h0303;
    reset_all(3);
    cmd_q.push_back(fixed_desc(0, 2000, 10));
    cmd_q.push_back(fixed_desc(1, 700, 14));
    cmd_q.push_back(fixed_desc(6, 1800, 8));
    cmd_q.push_back(fixed_desc(7, 96, 12));
    run_cycles(60);
    mem.inject_stray_r(5, 3);
    run_cycles(40);
    mem.inject_stray_b(9);
    run_cycles(40);
    mem.inject_stray_r(12, 1);
    run_cycles(40);
    mem.inject_stray_b(3);
    run_cycles(40);
    mem.inject_stray_b(15);
    wait_channels(11'b000_1100_0011, CASE_CYCLES);
    run_cycles(20);
    if (mem.stray_cycles == 0) fail("no stray response was delivered");
    $display("  %0d stray cycles injected, %0d pulses seen", mem.stray_cycles,
             stray_seen[0] + stray_seen[1]);
    mem.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Stray R beats of a channel's own ID after its command and before its AR handshake
  task automatic case_stray_r_before_ar();
    int channel = 2;
    int before_arvalid = 0;
    int while_arvalid = 0;
    longint stray_last;
    logic [4:0] out_last;
    begin_case("stray_r_before_ar");
    set_traffic(0, 4, 100);
    cfg_attr = 16'h0303;
    reset_all(3);
    run_cycles(4);

    // Hold AR and send stray bursts of the ID, one ending in RLAST per burst
    mem.ar_stall = 100;
    cmd_q.push_back(fixed_desc(channel, 1024, 2));
    mem.inject_stray_r(channel, 4);
    stray_last = mem.stray_fired;
    out_last   = u_dut.rd_out;
    for (int i = 0; i < 40; i++) begin
      if (i == 20) mem.inject_stray_r(channel, 1);
      if (i == 28) mem.inject_stray_r(channel, 2);
      cycle();

      // Note where each stray beat met the AR channel
      if (mem.stray_fired != stray_last) begin
        if (m_axi_arvalid === 1'b1) while_arvalid++;
        else before_arvalid++;
        stray_last = mem.stray_fired;
      end

      // Check that nothing but the stray flag moves
      if (m_rd_valid !== 6'd0) fail($sformatf("m_rd_valid %b with no AR accepted", m_rd_valid));
      if (rd_bytes !== 32'd0) fail($sformatf("rd_bytes %0d with no AR accepted", rd_bytes));
      if (err_valid !== 1'b0) fail("err_valid after stray beats");
      if (u_dut.u_resp.rd_cnt_reg[channel] !== 5'd0)
        fail($sformatf(
             "ID %0d counted %0d bursts with no AR accepted",
             channel,
             u_dut.u_resp.rd_cnt_reg[channel]
             ));
      if (u_dut.rd_out < out_last)
        fail($sformatf(
             "outstanding reads fell from %0d to %0d on a stray beat", out_last, u_dut.rd_out));
      out_last = u_dut.rd_out;
    end
    if (mem.ar_fires != 0) fail("AR accepted while held");
    $display("  %0d stray beats before ARVALID, %0d while ARVALID waited", before_arvalid,
             while_arvalid);
    if (before_arvalid == 0 || while_arvalid == 0)
      fail("stray beats did not cover both windows before the AR handshake");

    // Release AR and check the real transfer
    mem.ar_stall = 0;
    wait_channels(NUM_CH'(1 << channel), CASE_CYCLES);
    check_counters();
    end_case();
  endtask

  // Stray B of a channel's own ID in the cycle of the AW handshake of its only burst
  task automatic case_stray_b_on_aw(string name, bit [NUM_WR-1:0] channels, int row_bytes);
    logic [4:0] out_last;
    longint start;
    bit sent;
    int accepted = 0;
    int count = 0;
    rtm_dma_desc d[NUM_WR];
    begin_case(name);
    set_traffic(0, 4, 100);
    cfg_attr = 16'h0303;
    reset_all(3);
    run_cycles(4);

    // Hold real B responses so that only the strays can reach the DUT
    mem.b_stall = 100;
    for (int w = 0; w < NUM_WR; w++) begin
      if (channels[w]) begin
        d[w] = fixed_desc(FIRST_WR + w, row_bytes, 1);
        cmd_q.push_back(d[w]);
        mem.stray_b_on_aw[FIRST_WR+w] = 1;
        count++;
      end
    end
    out_last = u_dut.wr_out;
    start = cycle_count;

    // Run until every AW is accepted and every W beat is taken
    do begin
      cycle();
      if (u_dut.wr_out < out_last)
        fail($sformatf(
             "outstanding writes fell from %0d to %0d on a stray B", out_last, u_dut.wr_out));
      out_last = u_dut.wr_out;
      if (err_valid !== 1'b0) fail("err_valid after a stray B");
      sent = (cmd_q.size() == 0) && (mem.aw_q.size() == 0);
      for (int w = 0; w < NUM_WR; w++)
      if (channels[w] && (mem.desc[FIRST_WR+w] != d[w] || mem.cursor_row[FIRST_WR+w] < 1)) sent = 0;
      if (cycle_count - start > 2000) begin
        fail("watchdog: write bursts not sent");
        break;
      end
    end while (!sent);
    mem.stray_b_on_aw = '0;
    run_cycles(6);

    // Every burst stays outstanding, the strays only pulse
    for (int w = 0; w < NUM_WR; w++) begin
      if (channels[w]) begin
        int id = FIRST_WR + w;
        accepted += mem.bursts_seen[id];
        if (u_dut.u_resp.wr_cnt_reg[w] !== 5'(mem.bursts_seen[id]))
          fail($sformatf(
               "ID %0d counts %0d bursts, %0d AW accepted with no real B",
               id,
               u_dut.u_resp.wr_cnt_reg[w],
               mem.bursts_seen[id]
               ));
        if (ch_busy[id] !== 1'b1) fail($sformatf("channel %0d idle with its B outstanding", id));
      end
    end
    $display("  %0d AW handshakes, %0d stray B placed, %0d delivered, %0d stray pulses", accepted,
             mem.stray_b_placed, mem.stray_cycles, stray_seen[0] + stray_seen[1]);
    if (mem.stray_b_placed != count) fail("a stray B did not meet the AW of its only burst");
    if (u_dut.wr_out !== 5'(accepted))
      fail($sformatf(
           "outstanding writes %0d, %0d AW accepted with no real B", u_dut.wr_out, accepted));

    // Release the real responses and finish
    mem.b_stall = 0;
    wait_channels({channels, 6'd0}, CASE_CYCLES);
    mem.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Reset for extra + 1 clocks in mid-traffic with the memory model, then a command in the first
  // cycle
  task automatic case_reset(string name, int extra);
    rtm_dma_desc d;
    begin_case(name);
    set_traffic(20, 24, 70);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int c = 0; c < NUM_CH; c += 2) cmd_q.push_back(fixed_desc(c, 2500, 12));
    run_cycles(250);
    if (mem.read_q.size() == 0 && mem.b_q.size() == 0) fail("nothing in flight at the reset");
    reset_all(extra);
    mem.written.delete();
    mem.expected.delete();
    d = fixed_desc(1, 1000, 5);
    cmd_q.push_back(d);
    cmd_q.push_back(fixed_desc(8, 1000, 5));
    cycle();
    if (cmd_channel !== 4'd1 || cmd_valid !== 1'b1 || rst_n !== 1'b1)
      fail("command not presented in the first cycle after reset");
    wait_channels(11'b001_0000_0010, CASE_CYCLES);
    mem.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Run one read channel alone against a memory with no stalls, and return its stream beats,
  // their span and the cycles from its first R beat to its first stream beat
  task automatic stream_alone(int c, output longint beats, output longint span,
                              output longint latency);
    rtm_dma_desc rd = new;
    rd.channel = c;
    rd.row_bytes = 4096;
    rd.rows = 16;
    rd.stride = 4096;
    rd.base = alloc(rd.rows * rd.stride);
    mem.first_r_id[c] = -1;
    cmd_q.push_back(rd);
    wait_channels(NUM_CH'(1) << c, CASE_CYCLES);
    beats = consumer[c].beats;
    span = consumer[c].eof_cycle - consumer[c].first_cycle + 1;
    latency = consumer[c].first_cycle - mem.first_r_id[c];
    $display("  RD%0d alone: %0d beats in %0d cycles (%0.3f beats/clock), first beat %0d after R",
             c, beats, span, real'(beats) / real'(span), latency);
    if (beats != longint'(rd.total_beats()))
      fail($sformatf("RD%0d stream beat count does not match the transfer", c));
  endtask

  // One read and one write channel against a memory with no stalls, then each sliced stream
  // alone and RD4, which has no slice, for the latency that the slice adds
  task automatic case_throughput();
    rtm_dma_desc rd;
    rtm_dma_desc wr;
    real rate_r;
    real rate_w;
    longint beats;
    longint span;
    longint latency[NUM_RD];
    begin_case("throughput");
    set_traffic(0, 1, 100);
    cfg_attr = 16'h0303;
    reset_all(3);
    next_free = (next_free + 2 * PAGE_BYTES) & ~32'(PAGE_BYTES - 1);
    rd = new;
    rd.channel = 0;
    rd.row_bytes = 4096;
    rd.rows = 16;
    rd.stride = 4096;
    rd.base = alloc(rd.rows * rd.stride);
    wr = new;
    wr.channel = 6;
    wr.row_bytes = 4096;
    wr.rows = 16;
    wr.stride = 4096;
    wr.base = alloc(wr.rows * wr.stride);
    cmd_q.push_back(rd);
    cmd_q.push_back(wr);
    wait_channels(11'b000_0100_0001, CASE_CYCLES);
    rate_r = real'(mem.r_beats) / real'(mem.last_r - mem.first_r + 1);
    rate_w = real'(mem.w_fires) / real'(mem.last_w - mem.first_w + 1);
    beats  = consumer[0].beats;
    span   = consumer[0].eof_cycle - consumer[0].first_cycle + 1;
    $display("  R %0d beats at %0.3f beats/clock, W %0d beats at %0.3f beats/clock", mem.r_beats,
             rate_r, mem.w_fires, rate_w);
    $display("  RD0 stream %0d beats in %0d cycles (%0.3f beats/clock)", beats, span,
             real'(beats) / real'(span));
    if (mem.r_beats != longint'(rd.total_beats()) || mem.w_fires != longint'(wr.total_beats()))
      fail("beat counts do not match the transfers");
    if (beats != longint'(rd.total_beats()))
      fail("RD0 stream beat count does not match the transfer");
    if (rate_r < MIN_RATE) fail($sformatf("R rate %0.3f below %0.2f", rate_r, MIN_RATE));
    if (beats != span) fail("RD0 stream below one beat a clock");
    if (rate_w < MIN_RATE) fail($sformatf("W rate %0.3f below %0.2f", rate_w, MIN_RATE));
    mem.check_writes(1);

    // Sliced streams alone, then RD4
    for (int c = 0; c <= SLICED_LAST; c++) begin
      stream_alone(c, beats, span, latency[c]);
      if (beats != span) fail($sformatf("RD%0d stream below one beat a clock", c));
    end
    stream_alone(UNSLICED, beats, span, latency[UNSLICED]);
    for (int c = 0; c <= SLICED_LAST; c++) begin
      if (latency[c] != latency[UNSLICED] + SLICE_LATENCY)
        fail($sformatf(
             "RD%0d first beat %0d cycles after R, RD%0d %0d, expected %0d more",
             c,
             latency[c],
             UNSLICED,
             latency[UNSLICED],
             SLICE_LATENCY
             ));
    end
    check_counters();
    end_case();
  endtask

  bit [63:0] seed = 64'd1;

  // One read and one write channel at 200 cycles of memory latency
  task automatic case_long_latency();
    rtm_dma_desc rd;
    rtm_dma_desc wr;
    real rate_r;
    real rate_w;
    begin_case("latency_200");
    set_traffic(0, LONG_LATENCY, 100);
    mem.min_latency = LONG_LATENCY;
    cfg_attr = 16'h0303;
    reset_all(3);
    rd = fixed_desc(3, 4096, 12);
    wr = fixed_desc(9, 4096, 12);
    cmd_q.push_back(rd);
    cmd_q.push_back(wr);
    wait_channels(11'b010_0000_1000, CASE_CYCLES);
    rate_r = real'(mem.r_beats) / real'(mem.last_r - mem.first_r + 1);
    rate_w = real'(mem.w_fires) / real'(mem.last_w - mem.first_w + 1);
    $display("  R %0d beats at %0.3f beats/clock, W %0d beats at %0.3f beats/clock", mem.r_beats,
             rate_r, mem.w_fires, rate_w);
    if (rate_r < MIN_LONG_RATE) fail($sformatf("R rate %0.3f below %0.2f", rate_r, MIN_LONG_RATE));
    if (rate_w < MIN_LONG_RATE) fail($sformatf("W rate %0.3f below %0.2f", rate_w, MIN_LONG_RATE));
    mem.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Split the +CASES list, an empty list runs every case
  function automatic void parse_cases();
    string list = "";
    string name = "";
    void'($value$plusargs("CASES=%s", list));
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (name.len() != 0) case_list.push_back(name);
        name = "";
      end else begin
        name = {name, string'(list[i])};
      end
    end
    if (case_list.size() != 0) $display("running only the cases %s", list);
  endfunction

  function automatic bit want(string name);
    if (case_list.size() == 0) return 1;
    foreach (case_list[i]) begin
      if (case_list[i] == name) begin
        case_matched[name] = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // Report names in +CASES that match no case
  task automatic check_case_names();
    foreach (case_list[i]) begin
      if (!case_matched.exists(case_list[i])) begin
        $display("ERROR: no case named %s", case_list[i]);
        failed++;
      end
    end
  endtask

  // Scratchpad regions are handed out in order and wrap at the end
  function automatic bit [31:0] spad_alloc(int bytes);
    bit [31:0] base;
    if (spad_next_free + bytes + 4096 > SPAD_BYTES) spad_next_free = 0;
    base = 32'(spad_next_free + 32 * rng.range(0, 31));
    spad_next_free = int'(base) + bytes + 32 * rng.range(1, 8);
    spad_next_free = (spad_next_free + 31) & ~31;
    return base;
  endfunction

  function automatic rtm_dma_desc spad_desc(int channel, int max_row_bytes, int max_rows);
    rtm_dma_desc d = new;
    d.channel = channel;
    d.target  = 1;
    if (rng.chance(25)) d.row_bytes = 32 * rng.range(1, max_row_bytes / 32);
    else d.row_bytes = rng.range(1, max_row_bytes);
    d.rows   = rng.range(1, max_rows);
    d.stride = 32 * (d.beats_per_row() + rng.range(0, 3));
    d.base   = spad_alloc(d.rows * d.stride);
    return d;
  endfunction

  // Random ready also brings random read latency, ready always high the least latency
  function automatic void set_spad_traffic(int ready);
    spad.ready_percent = ready;
    spad.extra_latency = (ready < 100) ? SPAD_RD_MAX_LAT - SPAD_RD_LAT : 0;
    spad_next_free = 32 * rng.range(0, 64);
  endfunction

  // Start one transfer per chosen channel, on the scratchpad where spad_set says so
  task automatic mixed_round(bit [NUM_CH-1:0] chosen, bit [NUM_CH-1:0] spad_set, int max_row_bytes,
                             int max_rows);
    for (int c = 0; c < NUM_CH; c++) begin
      if (chosen[c]) begin
        rtm_dma_desc d;
        if (spad_set[c]) d = spad_desc(c, max_row_bytes, max_rows);
        else d = random_desc(c, max_row_bytes, max_rows);
        $display("  start %s", d.image());
        repeat (rng.range(0, 3)) cmd_q.push_back(null);
        cmd_q.push_back(d);
      end
    end
    wait_channels(chosen, CASE_CYCLES);
  endtask

  // Every channel alone on the scratchpad
  task automatic case_spad_each_channel();
    begin_case("spad_each_channel");
    set_traffic(20, 8, 70);
    set_spad_traffic(60);
    reset_all(3);
    for (int c = 0; c < NUM_CH; c++) begin
      mixed_round(NUM_CH'(1 << c), '1, 3000, 12);
      spad.check_writes(1);
    end
    if (mem.ar_fires != 0 || mem.aw_fires != 0)
      fail($sformatf("AXI saw %0d AR and %0d AW for scratchpad commands", mem.ar_fires, mem.aw_fires
           ));
    check_counters();
    end_case();
  endtask

  // AXI and scratchpad channels in the same pass with random stalls on both
  task automatic case_spad_mixed();
    begin_case("spad_mixed");
    set_traffic(30, 24, 60);
    set_spad_traffic(50);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int r = 0; r < 4; r++) begin
      bit [NUM_CH-1:0] spad_set;
      $display("  round %0d", r);
      if (r == 0) spad_set = 11'b000_1111_1000;
      else spad_set = NUM_CH'(rng.next());
      mixed_round('1, spad_set, 3000, 16);
      mem.check_writes(1);
      spad.check_writes(1);
      spad.written.delete();
      spad.expected.delete();
    end
    check_counters();
    end_case();
  endtask

  // One scratchpad read and one write with ready always high must move a beat a clock
  task automatic case_spad_full_rate();
    rtm_dma_desc rd;
    rtm_dma_desc wr;
    real rate_r;
    real rate_w;
    longint span_r;
    longint span_w;
    begin_case("spad_full_rate");
    set_traffic(0, 1, 100);
    set_spad_traffic(100);
    reset_all(3);
    rd = new;
    rd.channel = 4;
    rd.target = 1;
    rd.row_bytes = 4096;
    rd.rows = 16;
    rd.stride = 4096 + 64;
    rd.base = spad_alloc(rd.rows * rd.stride);
    wr = new;
    wr.channel = 7;
    wr.target = 1;
    wr.row_bytes = 4096;
    wr.rows = 16;
    wr.stride = 4096 + 64;
    wr.base = spad_alloc(wr.rows * wr.stride);
    cmd_q.push_back(rd);
    cmd_q.push_back(wr);
    wait_channels(11'b000_1001_0000, CASE_CYCLES);
    span_r = spad.last_fire[4] - spad.first_fire[4] + 1;
    span_w = spad.last_fire[7] - spad.first_fire[7] + 1;
    rate_r = real'(spad.fires[4]) / real'(span_r);
    rate_w = real'(spad.fires[7]) / real'(span_w);
    $display(
        "  read %0d beats in %0d cycles (%0.3f beats/clock), write %0d beats in %0d cycles (%0.3f beats/clock)",
        spad.fires[4], span_r, rate_r, spad.fires[7], span_w, rate_w);
    if (spad.fires[4] != longint'(rd.total_beats()) || spad.fires[7] != longint'(wr.total_beats()))
      fail("beat counts do not match the transfers");
    if (spad.fires[4] != span_r) fail($sformatf("read rate %0.3f, not one beat a clock", rate_r));
    if (spad.fires[7] != span_w) fail($sformatf("write rate %0.3f, not one beat a clock", rate_w));
    spad.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Abort with scratchpad reads in flight, then drain, clear and run again
  task automatic case_spad_abort();
    longint ar_mark;
    longint aw_mark;
    longint returned[NUM_RD];
    int in_flight;
    longint start;
    begin_case("spad_abort");
    set_traffic(15, 40, 60);
    set_spad_traffic(70);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int c = 0; c < 3; c++) cmd_q.push_back(fixed_desc(c, 2048 + rng.range(0, 900), 16));
    for (int c = 3; c < NUM_RD; c++) begin
      rtm_dma_desc d = spad_desc(c, 3000, 16);
      d.rows = 16;
      cmd_q.push_back(d);
    end
    cmd_q.push_back(spad_desc(7, 2500, 10));
    run_cycles(60);

    // Abort in a cycle that has reads in flight on the scratchpad
    start = cycle_count;
    while (spad.in_flight_before(cycle_count + 1) < 2 && cycle_count - start < 1000) cycle();
    in_flight = spad.reads.size();
    if (in_flight == 0) fail("no scratchpad reads in flight at the abort");
    $display("  abort with %0d scratchpad reads and %0d AXI read bursts in flight", in_flight,
             mem.read_q.size());
    abort_request = 1;
    cycle();
    for (int c = 0; c < NUM_RD; c++) returned[c] = spad.responses[c];
    cycle();
    ar_mark = mem.ar_fires;
    aw_mark = mem.aw_fires;
    wait_drained(CASE_CYCLES);
    if (spad.reads.size() != 0) fail("drained with scratchpad reads still in flight");
    run_cycles(50);

    // Beats returned after the abort never reach a stream
    for (int c = 3; c < NUM_RD; c++) begin
      if (consumer[c].beats > returned[c])
        fail($sformatf(
             "read stream %0d took %0d beats, only %0d returned before the abort",
             c,
             consumer[c].beats,
             returned[c]
             ));
      if (consumer[c].done) fail($sformatf("scratchpad read %0d completed despite the abort", c));
    end
    spad.check_writes(0);
    finish_halt(ar_mark, aw_mark, 0);

    // The scratchpad path works again after clear
    spad.written.delete();
    spad.expected.delete();
    mixed_round(11'b000_1011_1000, '1, 2000, 6);
    spad.check_writes(1);
    end_case();
  endtask

  // Byte counters see AXI beats only
  task automatic case_spad_byte_counters();
    begin_case("spad_byte_counters");
    set_traffic(10, 8, 80);
    set_spad_traffic(80);
    reset_all(3);
    clear_counters();
    mixed_round('1, '1, 2000, 8);
    run_cycles(4);
    if (rd_bytes !== 32'd0 || wr_bytes !== 32'd0)
      fail($sformatf("scratchpad traffic counted: rd_bytes %0d wr_bytes %0d", rd_bytes, wr_bytes));
    spad.check_writes(1);
    mixed_round('1, 11'b001_0101_0101, 2000, 8);
    mem.check_writes(1);
    spad.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Read and write windows of planes solved in column stripes
  function automatic int stripe_count(int width, int core);
    return (width + core - 1) / core;
  endfunction

  // Read window of stripe s in columns, as the interface specification gives it
  function automatic void stripe_read(int s, int width, int chain_w, int stages, output int lo,
                                      output int hi);
    int core = chain_w - 2 * stages;
    lo = s * core - stages;
    if (lo < 0) lo = 0;
    hi = (s + 1) * core + stages;
    if (hi > width) hi = width;
    hi = hi - 1;
  endfunction

  function automatic void stripe_core(int s, int width, int chain_w, int stages, output int lo,
                                      output int hi);
    int core = chain_w - 2 * stages;
    lo = s * core;
    hi = (s + 1) * core;
    if (hi > width) hi = width;
    hi = hi - 1;
  endfunction

  function automatic rtm_dma_desc window(int channel, bit target, bit [31:0] plane, int stride,
                                         int bpp, int lo, int hi, int rows);
    rtm_dma_desc d = new;
    d.channel = channel;
    d.target = target;
    d.base = plane + 32'(lo * bpp);
    d.row_bytes = (hi - lo + 1) * bpp;
    d.rows = rows;
    d.stride = 32'(stride);
    if (d.base[4:0] != 0) fail($sformatf("stripe window %s does not start on a beat", d.image()));
    return d;
  endfunction

  // Plane base in memory, placed so that its rows cross 4 KiB pages
  function automatic bit [31:0] plane_alloc(int bytes);
    bit [31:0] base = ((next_free + 2 * PAGE_BYTES) & ~32'(PAGE_BYTES - 1)) - 32 * rng.range(1, 40);
    next_free = base + bytes + PAGE_BYTES;
    return base;
  endfunction

  // Run stripe windows of random planes, reads and writes side by side
  task automatic stripe_windows(bit mid_start, bit odd_end, int planes);
    for (int p = 0; p < planes; p++) begin
      int stages = 8 * rng.range(1, 3);
      int chain_w = 2 * stages + 8 * rng.range(1, 8);
      int bpp = rng.chance(50) ? 4 : 8;
      int core = chain_w - 2 * stages;
      int width = core * rng.range(2, 5);
      int stride;
      int rows = rng.range(3, 9);
      int stripes;
      bit [31:0] plane_rd;
      bit [31:0] plane_wr;
      if (odd_end) width += rng.range(1, core - 1);
      stride = (bpp * width + 31) & ~31;
      if (rng.chance(50)) stride += 32 * rng.range(1, 6);
      stripes  = stripe_count(width, core);
      plane_rd = plane_alloc(stride * rows);
      plane_wr = plane_alloc(stride * rows);
      $display(
          "  plane %0d: width %0d, %0d bytes a pixel, stride %0d, CHAIN_W %0d, STAGES %0d, %0d stripes",
          p, width, bpp, stride, chain_w, stages, stripes);
      for (int s = 0; s < stripes; s++) begin
        int rd_lo, rd_hi, co_lo, co_hi;
        stripe_read(s, width, chain_w, stages, rd_lo, rd_hi);
        stripe_core(s, width, chain_w, stages, co_lo, co_hi);
        if (mid_start && rd_lo == 0) continue;
        if (odd_end && rd_hi != width - 1) continue;
        cmd_q.push_back(window(bpp == 4 ? 4 : 5, 0, plane_rd, stride, bpp, rd_lo, rd_hi, rows));
        cmd_q.push_back(window(7, 0, plane_wr, stride, bpp, co_lo, co_hi, rows));
        wait_channels((bpp == 4) ? 11'b000_1001_0000 : 11'b000_1010_0000, CASE_CYCLES);
      end
      mem.check_writes(1);
    end
  endtask

  task automatic case_stripe(string name, bit mid_start, bit odd_end);
    begin_case(name);
    set_traffic(25, 16, 70);
    cfg_attr = 16'h0303;
    reset_all(3);
    stripe_windows(mid_start, odd_end, 6);
    check_counters();
    end_case();
  endtask

  // Rows that cross a 4 KiB page inside the window
  task automatic case_stripe_cross_4k();
    int crossings = 0;
    begin_case("stripe_rows_cross_4k");
    set_traffic(25, 16, 70);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int p = 0; p < 6; p++) begin
      int bpp = (p % 2 == 0) ? 4 : 8;
      int lo = 8 * rng.range(1, 20);
      int hi = lo + rng.range(40, 300);
      int stride = ((bpp * (hi + 50) + 31) & ~31) + 32 * rng.range(0, 7);
      int rows = 10;
      bit [31:0] plane = plane_alloc(stride * rows);
      rtm_dma_desc rd = window(bpp == 4 ? 4 : 5, 0, plane, stride, bpp, lo, hi, rows);
      rtm_dma_desc wr = window(6 + p % 4, 0, plane_alloc(stride * rows), stride, bpp, lo, hi, rows);
      for (int y = 0; y < rows; y++) begin
        bit [31:0] first = rd.base + y * rd.stride;
        bit [31:0] last = first + rd.row_bytes - 1;
        if ((first >> 12) != (last >> 12)) crossings++;
      end
      $display("  start %s", rd.image());
      $display("  start %s", wr.image());
      cmd_q.push_back(rd);
      cmd_q.push_back(wr);
      wait_channels(NUM_CH'(1 << rd.channel) | NUM_CH'(1 << wr.channel), CASE_CYCLES);
    end
    $display("  %0d read rows cross a 4 KiB page", crossings);
    if (crossings == 0) fail("no row crossed a 4 KiB page");
    mem.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Stripes of one plane written side by side, then the plane and the halos read back
  task automatic case_stripe_plane(string name, bit target);
    int stages = 8;
    int chain_w = 48;
    int core = chain_w - 2 * stages;
    int width = 3 * core + 20;
    int rows = 7;
    int bpp;
    int stride;
    int stripes = stripe_count(width, core);
    bit [31:0] plane;
    beat_t image[int];
    begin_case(name);
    set_traffic(25, 16, 70);
    set_spad_traffic(60);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int k = 0; k < 2; k++) begin
      bpp = (k == 0) ? 4 : 8;
      stride = (bpp * width + 31) & ~31;
      plane = target ? spad_alloc(stride * rows) : plane_alloc(stride * rows);
      $display("  plane of %0d x %0d, %0d bytes a pixel, stride %0d, %0d stripes", width, rows,
               bpp, stride, stripes);

      // Write the core columns of each stripe
      for (int s = 0; s < stripes; s++) begin
        int lo, hi;
        stripe_core(s, width, chain_w, stages, lo, hi);
        cmd_q.push_back(window(7, target, plane, stride, bpp, lo, hi, rows));
        wait_channels(11'b000_1000_0000, CASE_CYCLES);
      end
      if (target) spad.check_writes(1);
      else mem.check_writes(1);

      // Read the whole plane and every halo window back
      cmd_q.push_back(window(4, target, plane, stride, bpp, 0, width - 1, rows));
      wait_channels(11'b000_0001_0000, CASE_CYCLES);
      for (int s = 0; s < stripes; s++) begin
        int lo, hi;
        stripe_read(s, width, chain_w, stages, lo, hi);
        cmd_q.push_back(window(5, target, plane, stride, bpp, lo, hi, rows));
        wait_channels(11'b000_0010_0000, CASE_CYCLES);
      end
    end
    check_counters();
    end_case();
  endtask


  // Expected contents of a copy target, the source beat at the same row and column
  function automatic void expect_copy(rtm_dma_desc d);
    rtm_dma_desc from = d.source;
    for (int y = 0; y < d.rows; y++) begin
      for (int x = 0; x < d.beats_per_row(); x++) begin
        bit [31:0] src = from.beat_addr(y, x);
        bit [31:0] dst = d.beat_addr(y, x);
        beat_t beat = from.target ? spad.read_image(int'(src >> 5)) : mem.read_image(src >> 5);
        if (d.target) spad.expected[int'(dst>>5)] = beat;
        else for (int i = 0; i < BEAT_BYTES; i++) mem.expected[dst+i] = beat[i*8+:8];
      end
    end
  endfunction

  // One copy segment: the read channel, and the write channel that takes its beats
  function automatic rtm_dma_desc copy_pair(int segment, bit src_spad, bit dst_spad, int beats,
                                            int rows, output rtm_dma_desc wr);
    rtm_dma_desc rd = new;
    int stride = 32 * (beats + rng.range(0, 3));
    rd.channel = (segment == 0) ? COPY_BLOCK_RD : COPY_FLOW_RD;
    rd.target = src_spad;
    rd.copy = 1;
    rd.row_bytes = 32 * beats;
    rd.rows = rows;
    rd.stride = stride;
    rd.base = src_spad ? spad_alloc(rows * stride) : plane_alloc(rows * stride);
    wr = new;
    wr.channel = (segment == 0) ? COPY_BLOCK_WR : COPY_FLOW_WR;
    wr.target = dst_spad;
    wr.copy = 1;
    wr.row_bytes = rd.row_bytes;
    wr.rows = rows;
    wr.stride = stride;
    wr.base = dst_spad ? spad_alloc(rows * stride) : plane_alloc(rows * stride);
    wr.source = rd;
    return rd;
  endfunction

  // Copy the chosen segments with copy set, then clear it once every channel is idle
  task automatic copy_round(bit [1:0] segments, bit src_spad, bit dst_spad, int max_beats,
                            int max_rows);
    bit [NUM_CH-1:0] channels = '0;
    copy_level = 1;
    for (int k = 0; k < 2; k++) begin
      if (segments[k]) begin
        rtm_dma_desc wr;
        rtm_dma_desc rd = copy_pair(
            k, src_spad, dst_spad, rng.range(1, max_beats), rng.range(1, max_rows), wr
        );
        $display("  copy %s", rd.image());
        $display("    to %s", wr.image());
        repeat (rng.range(0, 2)) cmd_q.push_back(null);
        if (rng.chance(50)) begin
          cmd_q.push_back(rd);
          cmd_q.push_back(wr);
        end else begin
          cmd_q.push_back(wr);
          cmd_q.push_back(rd);
        end
        channels[rd.channel] = 1;
        channels[wr.channel] = 1;
      end
    end
    wait_channels(channels, CASE_CYCLES);
    copy_level = 0;
    run_cycles(2);
    if (dst_spad) spad.check_writes(1);
    else mem.check_writes(1);
  endtask

  // Copies between the scratchpad and memory, one or both segments, with the datapath
  // offering beats on the copy targets in some rounds
  task automatic case_copy(string name, bit to_axi);
    begin_case(name);
    set_traffic(30, 24, 60);
    set_spad_traffic(60);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int r = 0; r < 6; r++) begin
      bit [1:0] segments = (r < 2) ? 2'(1 << r) : 2'b11;
      context_level = rng.chance(50);
      copy_intrude = (r % 2 == 1);
      intruder = '{rng.beat(), rng.beat()};
      if (copy_intrude)
        $display(
            "  round %0d, context %0d, datapath beats offered on WR0 and WR1", r, context_level
        );
      else $display("  round %0d, context %0d", r, context_level);
      copy_round(segments, !to_axi, to_axi ? 0 : 1, 150, 12);
    end
    copy_intrude  = 0;
    context_level = 0;
    if (to_axi && spad.written.size() != 0) fail("a copy to memory wrote the scratchpad");
    if (!to_axi && mem.aw_fires != 0) fail("a copy to the scratchpad issued AW");
    check_counters();
    end_case();
  endtask

  // Rate of the copy path: one beat a clock between scratchpad ends, and the rate of the
  // memory side when memory does not stall
  task automatic case_copy_rate();
    rtm_dma_desc rd[2];
    rtm_dma_desc wr[2];
    real rate;
    longint span;
    begin_case("copy_rate");
    set_traffic(0, 1, 100);
    set_spad_traffic(100);
    cfg_attr = 16'h0303;
    reset_all(3);

    // Both segments from scratchpad to scratchpad at once
    copy_level = 1;
    for (int k = 0; k < 2; k++) begin
      rd[k] = copy_pair(k, 1, 1, 128, 16, wr[k]);
      cmd_q.push_back(rd[k]);
      cmd_q.push_back(wr[k]);
    end
    wait_channels(11'b000_1111_0000, CASE_CYCLES);
    copy_level = 0;
    run_cycles(2);
    for (int k = 0; k < 2; k++) begin
      int c = wr[k].channel;
      span = spad.last_fire[c] - spad.first_fire[c] + 1;
      $display("  WR%0d took %0d beats from RD%0d in %0d cycles (%0.3f beats/clock)", c - FIRST_WR,
               spad.fires[c], rd[k].channel, span, real'(spad.fires[c]) / real'(span));
      if (spad.fires[c] != longint'(wr[k].total_beats()))
        fail($sformatf(
             "WR%0d wrote %0d beats of %0d", c - FIRST_WR, spad.fires[c], wr[k].total_beats()));
      if (spad.fires[c] != span)
        fail($sformatf("copy into WR%0d below one beat a clock", c - FIRST_WR));
    end
    spad.check_writes(1);

    // Scratchpad to memory, one segment
    next_free = (next_free + 2 * PAGE_BYTES) & ~32'(PAGE_BYTES - 1);
    copy_level = 1;
    rd[0] = copy_pair(0, 1, 0, 128, 16, wr[0]);
    cmd_q.push_back(rd[0]);
    cmd_q.push_back(wr[0]);
    wait_channels(11'b000_0110_0000, CASE_CYCLES);
    copy_level = 0;
    run_cycles(2);
    rate = real'(mem.w_fires) / real'(mem.last_w - mem.first_w + 1);
    $display("  scratchpad to memory: W %0d beats at %0.3f beats/clock", mem.w_fires, rate);
    if (mem.w_fires != longint'(wr[0].total_beats())) fail("W beat count does not match the copy");
    if (rate < MIN_RATE) fail($sformatf("W rate %0.3f below %0.2f", rate, MIN_RATE));
    mem.check_writes(1);

    // Memory to scratchpad, one segment
    spad.fires[COPY_FLOW_WR] = 0;
    spad.first_fire[COPY_FLOW_WR] = -1;
    spad.last_fire[COPY_FLOW_WR] = -1;
    copy_level = 1;
    rd[1] = copy_pair(1, 0, 1, 128, 16, wr[1]);
    cmd_q.push_back(rd[1]);
    cmd_q.push_back(wr[1]);
    wait_channels(11'b000_1001_0000, CASE_CYCLES);
    copy_level = 0;
    run_cycles(2);
    span = spad.last_fire[wr[1].channel] - spad.first_fire[wr[1].channel] + 1;
    rate = real'(spad.fires[wr[1].channel]) / real'(span);
    $display("  memory to scratchpad: %0d beats written at %0.3f beats/clock",
             spad.fires[wr[1].channel], rate);
    if (rate < MIN_RATE) fail($sformatf("scratchpad write rate %0.3f below %0.2f", rate, MIN_RATE));
    spad.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Abort in the middle of a copy to memory, then clear and copy both ways again
  task automatic case_copy_abort();
    rtm_dma_desc wr;
    rtm_dma_desc rd;
    longint ar_mark;
    longint aw_mark;
    longint start;
    begin_case("copy_abort");
    set_traffic(30, 40, 60);
    set_spad_traffic(70);
    cfg_attr = 16'h0303;
    reset_all(3);
    copy_level = 1;
    for (int k = 0; k < 2; k++) begin
      rd = copy_pair(k, 1, 0, 60 + rng.range(0, 60), 12, wr);
      cmd_q.push_back(rd);
      cmd_q.push_back(wr);
    end

    // Abort once memory has taken some of the copied beats
    start = cycle_count;
    while (mem.w_fires < 40 && cycle_count - start < 5000) cycle();
    $display("  abort after %0d W beats, %0d write bursts in flight", mem.w_fires,
             mem.aw_q.size() + mem.b_q.size());
    if (mem.w_fires < 40) fail("the copy wrote too little before the abort");
    abort_request = 1;
    cycle();
    cycle();
    ar_mark = mem.ar_fires;
    aw_mark = mem.aw_fires;
    wait_drained(CASE_CYCLES);
    run_cycles(50);
    if (!mem.quiet()) fail("memory model still holds bursts after drained");
    if (mem.ar_fires != ar_mark) fail("the copy from the scratchpad issued AR");
    if (mem.aw_fires > aw_mark + 2)
      fail($sformatf("new AW after the abort: %0d->%0d", aw_mark, mem.aw_fires));
    if (mem.write_done_cycle[0] >= 0 && mem.write_done_cycle[1] >= 0)
      fail("both copies completed despite the abort");
    mem.check_writes(0);
    check_counters();

    // Clear, drop copy, and copy both ways
    clear_request = 1;
    cycle();
    cycle();
    copy_level = 0;
    cycle();
    if (ch_busy !== '0) fail($sformatf("ch_busy %b after clear", ch_busy));
    mem.reset();
    mem.written.delete();
    mem.expected.delete();
    stray_seen = '{0, 0};
    count_clear_request = 1;
    run_cycles(2);
    copy_round(2'b11, 0, 1, 80, 8);
    copy_round(2'b11, 1, 0, 80, 8);
    random_round('1, 3, 3000, 8);
    mem.check_writes(1);
    check_counters();
    end_case();
  endtask

  // Responses whose ID names a channel with bursts outstanding but the other context are
  // stray, in both contexts
  task automatic case_stray_wrong_context();
    begin_case("stray_wrong_context");
    set_traffic(20, 16, 70);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int ctx = 0; ctx < 2; ctx++) begin
      int other = 16 * (1 - ctx);
      longint on_open = mem.stray_on_open;
      context_level = 1'(ctx);
      run_cycles(2);
      mem.b_stall = 85;
      cmd_q.push_back(fixed_desc(1, 2500, 10));
      cmd_q.push_back(fixed_desc(3, 700, 14));
      cmd_q.push_back(fixed_desc(7, 1800, 8));
      cmd_q.push_back(fixed_desc(9, 96, 12));
      run_cycles(80);
      mem.inject_stray_r(other + 1, 3);
      mem.inject_stray_b(other + 7);
      run_cycles(30);
      mem.inject_stray_r(other + 3, 1);
      mem.inject_stray_b(other + 9);
      mem.inject_stray_r(16 * ctx + 5, 2);
      run_cycles(30);
      mem.inject_stray_b(other + 7);
      mem.inject_stray_r(other + 1, 16);
      mem.b_stall = 20;
      wait_channels(11'b010_1000_1010, CASE_CYCLES);
      run_cycles(20);
      $display("  context %0d: %0d stray cycles so far of context 0 and %0d of context 1", ctx,
               mem.stray_cycles_ctx[0], mem.stray_cycles_ctx[1]);
      $display("  %0d strays of context %0d met a burst outstanding on their channel",
               mem.stray_on_open - on_open, 1 - ctx);
      if (mem.stray_on_open - on_open < 2)
        fail("fewer than two strays of the other context met a burst outstanding on their channel");
      if (err_valid !== 1'b0) fail("err_valid after stray responses");
      mem.check_writes(1);
      check_counters();
    end
    context_level = 0;
    end_case();
  endtask

  // Command pair of a split SOLVE pass: du on RD4 and WR1 or WR4, G on RD5
  function automatic rtm_dma_desc solve_desc(int channel, int pixels, int bytes_per_pixel,
                                             int rows);
    rtm_dma_desc d = new;
    d.channel = channel;
    d.row_bytes = pixels * bytes_per_pixel;
    d.rows = rows;
    d.stride = (d.row_bytes + 32 * rng.range(1, 4) + 31) & ~31;
    d.base = alloc(d.rows * d.stride);
    return d;
  endfunction

  // WR4 beside WR1, RD4 and RD5 in both ID contexts, with strays of the other context on
  // WR4's ID while its bursts are outstanding
  task automatic case_wr4_contexts();
    begin_case("wr4_both_contexts");
    set_traffic(20, 24, 70);
    cfg_attr = 16'h0303;
    reset_all(3);
    for (int ctx = 0; ctx < 2; ctx++) begin
      int own = 16 * ctx + CH_WR4;
      int other = 16 * (1 - ctx) + CH_WR4;
      longint own_mark = aw_id_seen[own];
      longint other_mark = aw_id_seen[other];
      longint stray_mark = mem.stray_cycles_ctx[1-ctx];
      int pixels0 = 8 * rng.range(20, 40);
      int pixels1 = 8 * rng.range(20, 40) + rng.range(1, 7);
      context_level = 1'(ctx);
      run_cycles(2);
      mem.b_stall = 80;
      cmd_q.push_back(solve_desc(4, pixels0 + pixels1, 4, 6));
      cmd_q.push_back(solve_desc(5, pixels0 + pixels1, 8, 6));
      cmd_q.push_back(solve_desc(7, pixels0, 4, 6));
      cmd_q.push_back(solve_desc(CH_WR4, pixels1, 4, 6));
      while (aw_id_seen[own] == own_mark && cycle_count - case_start < CASE_CYCLES) cycle();
      run_cycles(20);
      mem.inject_stray_b(other);
      run_cycles(20);
      mem.inject_stray_b(other);
      mem.b_stall = 20;
      wait_channels(11'b100_1011_0000, CASE_CYCLES);
      run_cycles(20);
      $display("  context %0d: %0d AW with ID %0d, %0d with ID %0d, %0d stray cycles of context %0d",
               ctx, aw_id_seen[own] - own_mark, own, aw_id_seen[other] - other_mark, other,
               mem.stray_cycles_ctx[1-ctx] - stray_mark, 1 - ctx);
      if (aw_id_seen[own] == own_mark) fail($sformatf("no AW with ID %0d", own));
      if (aw_id_seen[other] != other_mark)
        fail($sformatf("AW with ID %0d while the pass runs context %0d", other, ctx));
      if (mem.stray_cycles_ctx[1-ctx] == stray_mark)
        fail("no stray B of the other context was delivered");
      if (err_valid !== 1'b0) fail("err_valid after stray B on the ID of WR4");
      mem.check_writes(1);
      check_counters();
    end
    context_level = 0;
    end_case();
  endtask

  // Abort while WR4 has bursts outstanding beside the other channels of a split SOLVE pass
  task automatic case_abort_wr4();
    longint ar_mark;
    longint aw_mark;
    longint start;
    begin_case("abort_wr4_busy");
    set_traffic(15, 40, 60);
    cfg_attr = 16'h0303;
    reset_all(3);
    cmd_q.push_back(solve_desc(4, 960, 4, 16));
    cmd_q.push_back(solve_desc(5, 960, 8, 16));
    cmd_q.push_back(solve_desc(7, 480, 4, 16));
    cmd_q.push_back(solve_desc(CH_WR4, 480, 4, 16));
    start = cycle_count;
    while ((mem.bursts_seen[CH_WR4] < 3 || mem.write_open[CH_WR4-FIRST_WR] == 0) &&
           cycle_count - start < 20000)
      cycle();
    if (ch_busy[CH_WR4] !== 1'b1 || mem.write_open[CH_WR4-FIRST_WR] == 0)
      fail("WR4 idle or without a burst outstanding at the abort");
    $display("  abort with %0d WR4 bursts accepted, %0d write bursts in flight",
             mem.bursts_seen[CH_WR4], mem.aw_q.size() + mem.b_q.size());
    abort_request = 1;
    cycle();
    cycle();
    ar_mark = mem.ar_fires;
    aw_mark = mem.aw_fires;
    if (mem.write_done_cycle[CH_WR4-FIRST_WR] >= 0) fail("WR4 finished before the abort");
    finish_halt(ar_mark, aw_mark, 0);
    end_case();
  endtask

  // RD4 and RD5 of a pure SOLVE pass at 200 cycles of latency and 30 % R stalls. The FIFOs
  // of the two-chain build must keep a burst due at nearly every cycle in which the memory
  // could send a beat, which gives the 0.70 beats a clock that the memory allows.
  task automatic case_split_solve_rate();
    rtm_dma_desc du;
    rtm_dma_desc g;
    real rate;
    real offered;
    real used;
    begin_case("split_solve_rate");
    set_traffic(0, LONG_LATENCY, 100);
    mem.min_latency = LONG_LATENCY;
    mem.r_stall = SOLVE_STALL;
    cfg_attr = 16'h0303;
    reset_all(3);
    du = solve_desc(4, 512, 4, 24);
    g = solve_desc(5, 512, 8, 24);
    pair_du_g = 1;
    cmd_q.push_back(du);
    cmd_q.push_back(g);
    wait_channels(11'b000_0011_0000, CASE_CYCLES);
    pair_du_g = 0;
    rate = real'(mem.r_beats) / real'(mem.last_r - mem.first_r + 1);
    offered = real'(mem.r_offers_last - mem.r_offers_first + 1) /
        real'(mem.last_r - mem.first_r + 1);
    used = real'(mem.r_beats) / real'(mem.r_offers_last - mem.r_offers_first + 1);
    $display("  R %0d beats at %0.3f beats/clock, memory offered %0.3f, %0.3f of it used",
             mem.r_beats, rate, offered, used);
    $display("  RD4 %0d and RD5 %0d beats", consumer[4].beats, consumer[5].beats);
`ifdef RTM_DMA_CHAN_BLOCK
    $display("  the layout build keeps 64-beat FIFOs, rate not checked");
`else
    if (CHAINS > 1 && used < SOLVE_USED)
      fail($sformatf("bursts in flight used %0.3f of the R cycles offered, below %0.2f", used,
                     SOLVE_USED));
    if (CHAINS == 1) $display("  one-chain FIFOs, rate not checked");
`endif
    check_counters();
    end_case();
  endtask

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    $display("rtm_dma unit test, seed %0d", seed);
    rng  = new(seed);
    mem  = new(seed * 3 + 1);
    spad = new(seed * 13 + 5);
    for (int c = 0; c < NUM_RD; c++) begin
      consumer[c] = new(c, mem, seed * 7 + 64'(c));
      consumer[c].spad = spad;
    end
    for (int w = 0; w < NUM_WR; w++) begin
      producer[w] = new(w, mem, seed * 11 + 64'(w));
      producer[w].spad = spad;
    end
    next_free = 32'h1000_0000 + 32 * rng.range(0, 1000);
    rst_n = 0;
    cmd_valid = 0;
    cmd_channel = 0;
    cmd_base = 0;
    cmd_row_bytes = 0;
    cmd_rows = 0;
    cmd_stride = 0;
    cmd_target = 0;
    abort = 0;
    clear = 0;
    count_clear = 0;
    cfg_attr = 16'h0303;
    m_rd_ready = '0;
    s_wr_valid = '0;
    s_wr_data = '0;
    s_wr_eol = '0;
    s_wr_eof = '0;
    m_spad_rd_ready = '0;
    m_spad_rd_resp = '0;
    m_spad_rd_data = '0;
    m_spad_wr_ready = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      chan_spad[c] = 0;
      chan_copy[c] = 0;
    end
    copy = 0;
    id_context = 0;
    for (int i = 0; i < 32; i++) aw_id_seen[i] = 0;
    parse_cases();

    if (want("random_light")) case_random("random_light", 10, 8, 90, 3000);
    if (want("random_stalls")) case_random("random_stalls", 35, 40, 50, 3000);
    if (want("random_slow_consumers")) case_random("random_slow_consumers", 10, 16, 20, 3000);
    if (want("random_short_rows")) case_random("random_short_rows", 10, 8, 90, 100);
    if (want("r_error_first_beat")) case_error("r_error_first_beat", 1, 2, 2, 0, 0, 2'd2, '0);
    if (want("r_error_mid_burst")) case_error("r_error_mid_burst", 1, 4, 1, 0, 7, 2'd3, '0);
    if (want("r_error_row_end")) case_error("r_error_row_end", 1, 0, 2, 1, -1, 2'd2, '0);
    if (want("b_error_mid_transfer")) case_error("b_error_mid_transfer", 0, 7, 3, 0, 0, 2'd2, '0);
    if (want("b_error_row_end")) case_error("b_error_row_end", 0, 9, 1, 1, 0, 2'd3, '0);
    if (want("r_error_then_more_errors"))
      case_error("r_error_then_more_errors", 1, 1, 4, 0, 0, 2'd2, 11'b001_0000_1000);
    if (want("abort_reads_in_flight")) case_abort();
    if (want("stray_responses")) case_stray();
    if (want("stray_r_before_ar")) case_stray_r_before_ar();
    if (want("b_error_wr4")) case_error("b_error_wr4", 0, 10, 2, 0, 0, 2'd2, '0);
    if (want("b_error_wr4_row_end")) case_error("b_error_wr4_row_end", 0, 10, 1, 1, 0, 2'd3, '0);
    if (want("b_error_wr4_then_wr0"))
      case_error("b_error_wr4_then_wr0", 0, 10, 3, 0, 0, 2'd2, 11'b000_0100_0000);
    if (want("abort_wr4_busy")) case_abort_wr4();
    if (want("stray_b_on_aw")) case_stray_b_on_aw("stray_b_on_aw", 5'b00010, 32);
    if (want("stray_b_on_aw_wr4")) case_stray_b_on_aw("stray_b_on_aw_wr4", 5'b10000, 32);
    if (want("stray_b_on_aw_all_channels"))
      case_stray_b_on_aw("stray_b_on_aw_all_channels", 5'b11111, 512);
    if (want("wr4_both_contexts")) case_wr4_contexts();
    if (want("split_solve_rate")) case_split_solve_rate();
    if (want("reset_mid_traffic")) case_reset("reset_mid_traffic", 2);
    if (want("reset_one_clock")) case_reset("reset_one_clock", 0);
    if (want("throughput")) case_throughput();
    if (want("latency_200")) case_long_latency();
    if (want("spad_each_channel")) case_spad_each_channel();
    if (want("spad_mixed")) case_spad_mixed();
    if (want("spad_full_rate")) case_spad_full_rate();
    if (want("spad_abort")) case_spad_abort();
    if (want("spad_byte_counters")) case_spad_byte_counters();
    if (want("stripe_mid_row_start")) case_stripe("stripe_mid_row_start", 1, 0);
    if (want("stripe_odd_end")) case_stripe("stripe_odd_end", 0, 1);
    if (want("stripe_rows_cross_4k")) case_stripe_cross_4k();
    if (want("stripe_plane_axi")) case_stripe_plane("stripe_plane_axi", 0);
    if (want("stripe_plane_spad")) case_stripe_plane("stripe_plane_spad", 1);
    if (want("stray_wrong_context")) case_stray_wrong_context();
    if (want("copy_spad_to_axi")) case_copy("copy_spad_to_axi", 1);
    if (want("copy_axi_to_spad")) case_copy("copy_axi_to_spad", 0);
    if (want("copy_rate")) case_copy_rate();
    if (want("copy_abort")) case_copy_abort();
    check_case_names();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
