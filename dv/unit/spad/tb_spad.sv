// Scratchpad testbench

module tb_spad #(
    parameter int SPAD_KIB = 512
);

  // The shared definitions hold many constants this testbench does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int READS = RTM_NUM_RD;
  localparam int WRITES = RTM_NUM_WR;
  localparam int PORTS = RTM_NUM_CH;
  localparam int ADDR_W = RTM_SPAD_ADDR_W;
  localparam int DATA_W = RTM_AXI_DATA_W;
  localparam int LAT = RTM_SPAD_RD_LAT;
  localparam int MAX_LAT = RTM_SPAD_RD_MAX_LAT;
  localparam int BANK_LAT = 3;
  localparam int SLOTS = 2;
  localparam int BEATS = SPAD_KIB * 1024 / RTM_BEAT_BYTES;
  localparam int BANKS = 4;
  localparam int FAIR_BOUND = 2 * PORTS - 1;
  localparam int CASE_CYCLES = 200000;
  localparam int SHOW_ERRORS = 8;
  localparam int STREAM_BEATS = 256;

  typedef logic [DATA_W-1:0] beat_t;

  typedef struct {
    int    gap;
    int    addr;
    beat_t data;
  } req_t;

  typedef struct {
    int    cycle;
    int    port;
    int    addr;
    beat_t data;
  } event_t;

  typedef struct {
    int    due;
    int    accepted;
    int    addr;
    beat_t data;
  } expect_t;

  bit                       clk;
  logic                     rst_n = 1'b0;
  logic [        READS-1:0] rd_valid = '0;
  wire  [        READS-1:0] rd_ready;
  logic [ READS*ADDR_W-1:0] rd_addr = '0;
  wire  [        READS-1:0] rd_resp;
  wire  [ READS*DATA_W-1:0] rd_data;
  logic [       WRITES-1:0] wr_valid = '0;
  wire  [       WRITES-1:0] wr_ready;
  logic [WRITES*ADDR_W-1:0] wr_addr = '0;
  logic [WRITES*DATA_W-1:0] wr_data = '0;

  rtm_spad #(
      .SPAD_KIB(SPAD_KIB)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_rd_valid(rd_valid),
      .s_rd_ready(rd_ready),
      .s_rd_addr (rd_addr),
      .m_rd_resp (rd_resp),
      .m_rd_data (rd_data),
      .s_wr_valid(wr_valid),
      .s_wr_ready(wr_ready),
      .s_wr_addr (wr_addr),
      .s_wr_data (wr_data)
  );

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("  pass: %s", what);
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < DATA_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int bank_of(input int addr);
    return addr % BANKS;
  endfunction

  // ------------------------------------------------------------------
  // Requesters
  // ------------------------------------------------------------------

  // Ports 0 to 5 are the read ports, 6 to 9 the write ports
  req_t port_queue[PORTS][$];
  bit port_valid[PORTS];
  bit gap_armed[PORTS];
  int gap_left[PORTS];
  bit fired[PORTS];

  function automatic void push(input int port, input int gap, input int addr, input beat_t data);
    req_t item;
    item.gap  = gap;
    item.addr = addr % BEATS;
    item.data = data;
    port_queue[port].push_back(item);
  endfunction

  function automatic void drop_requests();
    for (int port = 0; port < PORTS; port++) begin
      port_queue[port].delete();
      port_valid[port] = 1'b0;
      gap_armed[port]  = 1'b0;
      fired[port]      = 1'b0;
    end
  endfunction

  // Retire accepted requests and present the next ones
  function automatic void drive();
    for (int port = 0; port < PORTS; port++) begin
      if (port_valid[port] && fired[port]) begin
        void'(port_queue[port].pop_front());
        port_valid[port] = 1'b0;
        gap_armed[port]  = 1'b0;
      end
      fired[port] = 1'b0;
      if (!port_valid[port] && port_queue[port].size() > 0) begin
        if (!gap_armed[port]) begin
          gap_left[port]  = port_queue[port][0].gap;
          gap_armed[port] = 1'b1;
        end
        if (gap_left[port] == 0) port_valid[port] = 1'b1;
        else gap_left[port]--;
      end
    end

    // Drive idle ports with noise
    for (int port = 0; port < PORTS; port++) begin
      logic [ADDR_W-1:0] addr;
      beat_t data;
      addr = port_valid[port] ? ADDR_W'(port_queue[port][0].addr) : ADDR_W'($urandom);
      data = port_valid[port] ? port_queue[port][0].data : random_beat();
      if (port < READS) begin
        rd_valid[port] = port_valid[port];
        rd_addr[port*ADDR_W+:ADDR_W] = addr;
      end else begin
        wr_valid[port-READS] = port_valid[port];
        wr_addr[(port-READS)*ADDR_W+:ADDR_W] = addr;
        wr_data[(port-READS)*DATA_W+:DATA_W] = data;
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Memory model and monitor
  // ------------------------------------------------------------------

  beat_t model[int];
  int last_write[int];
  event_t waiting[PORTS][$];
  event_t last_written;
  expect_t expect_q[READS][$];
  event_t hs_log[$];
  event_t resp_log[$];

  int cycle;
  int case_start;
  string case_name = "power-on";
  bit in_reset;
  int release_cycle;

  // Per-case counters
  int n_reads;
  int n_writes;
  int n_resp;
  int n_hazards;
  int err_data;
  int err_missing;
  int err_unexpected;
  int err_ready;
  int err_bank;
  int err_unknown;
  int err_reset_ready;
  int err_reset_resp;
  int reset_cycles;
  int reset_held_cycles;
  int max_wait;
  int max_latency;
  int max_beats;
  int dropped_writes;
  int wait_now[PORTS];
  int port_beats[PORTS];
  int first_valid[PORTS];
  int last_fire[PORTS];

  function automatic void report(input string what);
    if (err_data + err_missing + err_unexpected + err_ready + err_bank + err_unknown +
        err_reset_ready + err_reset_resp <= SHOW_ERRORS) begin
      $display("ERROR: %s: cycle %0d: %s", case_name, cycle, what);
    end
  endfunction

  function automatic void clear_counters();
    n_reads = 0;
    n_writes = 0;
    n_resp = 0;
    n_hazards = 0;
    err_data = 0;
    err_missing = 0;
    err_unexpected = 0;
    err_ready = 0;
    err_bank = 0;
    err_unknown = 0;
    err_reset_ready = 0;
    err_reset_resp = 0;
    reset_cycles = 0;
    reset_held_cycles = 0;
    max_wait = 0;
    max_latency = 0;
    max_beats = 0;
    dropped_writes = 0;
    for (int port = 0; port < PORTS; port++) begin
      port_beats[port]  = 0;
      first_valid[port] = -1;
      last_fire[port]   = -1;
    end
    hs_log.delete();
    resp_log.delete();
  endfunction

  function automatic void monitor_reset();
    logic [PORTS-1:0] valid = {wr_valid, rd_valid};
    logic [PORTS-1:0] ready = {wr_ready, rd_ready};
    if (ready != '0) begin
      err_reset_ready++;
      report($sformatf("ready %b while in reset", ready));
    end
    // The response register may still show the last cycle before reset
    if (in_reset && rd_resp != '0) begin
      err_reset_resp++;
      report($sformatf("response %b in reset", rd_resp));
    end
    if (valid != '0) reset_held_cycles++;
    reset_cycles++;
    in_reset = 1'b1;
    for (int port = 0; port < READS; port++) expect_q[port].delete();
    for (int port = READS; port < PORTS; port++) dropped_writes += waiting[port].size();
    for (int port = 0; port < PORTS; port++) waiting[port].delete();
    for (int port = 0; port < PORTS; port++) begin
      fired[port] = 1'b0;
      wait_now[port] = 0;
    end
  endfunction

  // Serve each bank the oldest waiting request on it, by handshake cycle and then port, if
  // that request heads its port. All banks choose before any request leaves, so a port is
  // served once a cycle at most. Reads take the model data, writes update the model.
  function automatic void grant_banks();
    int chosen[BANKS];
    for (int bank = 0; bank < BANKS; bank++) begin
      int pick_port = -1;
      int pick_index = -1;
      for (int port = 0; port < PORTS; port++) begin
        foreach (waiting[port][index]) begin
          if (bank_of(
                  waiting[port][index].addr
              ) == bank && (pick_port < 0 || waiting[port][index].cycle <
                            waiting[pick_port][pick_index].cycle)) begin
            pick_port  = port;
            pick_index = index;
          end
        end
      end
      chosen[bank] = (pick_index == 0) ? pick_port : -1;
    end

    for (int bank = 0; bank < BANKS; bank++) begin
      if (chosen[bank] >= 0) begin
        event_t taken = waiting[chosen[bank]].pop_front();
        if (chosen[bank] < READS) begin
          expect_t item;
          item.due      = cycle + BANK_LAT;
          item.accepted = taken.cycle;
          item.addr     = taken.addr;
          if (model.exists(taken.addr)) begin
            item.data = model[taken.addr];
          end else begin
            item.data = 'x;
            err_unknown++;
            report($sformatf("read of address %0d, never written", taken.addr));
          end
          expect_q[chosen[bank]].push_back(item);
        end else begin
          model[taken.addr] = taken.data;
          last_written = taken;
        end
      end
    end
  endfunction

  function automatic void monitor_run();
    logic [PORTS-1:0] valid = {wr_valid, rd_valid};
    logic [PORTS-1:0] ready = {wr_ready, rd_ready};
    logic [PORTS-1:0] fire = valid & ready;
    int addr[PORTS];
    int bank_reads[BANKS];
    int beats;

    if (in_reset) begin
      in_reset = 1'b0;
      release_cycle = cycle;
    end

    for (int port = 0; port < PORTS; port++) begin
      addr[port] = (port < READS) ? int'(rd_addr[port*ADDR_W+:ADDR_W]) :
          int'(wr_addr[(port-READS)*ADDR_W+:ADDR_W]);
    end

    // Accept while a slot of the port is free
    for (int port = 0; port < PORTS; port++) begin
      if (ready[port] != (waiting[port].size() < SLOTS)) begin
        err_ready++;
        report(
            $sformatf(
            "port %0d: ready %0d with %0d requests waiting", port, ready[port], waiting[port].size()
            ));
      end
    end

    grant_banks();

    // Check responses due in this cycle
    for (int bank = 0; bank < BANKS; bank++) bank_reads[bank] = 0;
    for (int port = 0; port < READS; port++) begin
      while (expect_q[port].size() > 0 && expect_q[port][0].due < cycle) begin
        err_missing++;
        report($sformatf("read port %0d: no response for address %0d", port, expect_q[port][0].addr
               ));
        void'(expect_q[port].pop_front());
      end
      if (rd_resp[port]) begin
        if (expect_q[port].size() > 0 && expect_q[port][0].due == cycle) begin
          event_t seen;
          seen.cycle = cycle;
          seen.port  = port;
          seen.addr  = expect_q[port][0].addr;
          seen.data  = rd_data[port*DATA_W+:DATA_W];
          resp_log.push_back(seen);
          n_resp++;
          bank_reads[bank_of(seen.addr)]++;
          if (cycle - expect_q[port][0].accepted > max_latency) begin
            max_latency = cycle - expect_q[port][0].accepted;
          end
          if (seen.data !== expect_q[port][0].data) begin
            err_data++;
            report($sformatf(
                   "read port %0d: address %0d returned %h, expected %h",
                   port,
                   seen.addr,
                   seen.data,
                   expect_q[port][0].data
                   ));
          end
          void'(expect_q[port].pop_front());
        end else begin
          err_unexpected++;
          report($sformatf("read port %0d: response without a request", port));
        end
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_reads[bank] > 1) begin
        err_bank++;
        report($sformatf("bank %0d answered %0d reads in one cycle", bank, bank_reads[bank]));
      end
    end

    // Queue the handshakes of this cycle behind the waiting requests
    beats = 0;
    for (int port = 0; port < PORTS; port++) begin
      if (fire[port]) begin
        event_t seen;
        seen.cycle = cycle;
        seen.port  = port;
        seen.addr  = addr[port];
        seen.data  = (port < READS) ? 'x : wr_data[(port-READS)*DATA_W+:DATA_W];
        waiting[port].push_back(seen);
        hs_log.push_back(seen);
        beats++;
        if (port < READS) begin
          if (last_write.exists(addr[port]) && cycle - last_write[addr[port]] <= LAT) n_hazards++;
          n_reads++;
        end else begin
          last_write[addr[port]] = cycle;
          n_writes++;
        end
      end
    end
    if (beats > max_beats) max_beats = beats;

    // Measure waits and rates
    for (int port = 0; port < PORTS; port++) begin
      if (valid[port] && first_valid[port] < 0) first_valid[port] = cycle;
      if (valid[port] && !ready[port]) begin
        wait_now[port]++;
        if (wait_now[port] > max_wait) max_wait = wait_now[port];
      end else begin
        wait_now[port] = 0;
      end
      if (fire[port]) begin
        port_beats[port]++;
        last_fire[port] = cycle;
      end
      fired[port] = fire[port];
    end
  endfunction

  // Sample every port in the middle of the cycle
  always @(negedge clk) begin
    cycle++;
    if (!rst_n) monitor_reset();
    else monitor_run();
    if (cycle - case_start > CASE_CYCLES) begin
      $display("ERROR: %s: watchdog expired after %0d cycles", case_name, CASE_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // ------------------------------------------------------------------
  // Sequencing
  // ------------------------------------------------------------------

  task automatic step();
    drive();
    @(posedge clk);
    #1;
  endtask

  function automatic bit busy();
    for (int port = 0; port < PORTS; port++) begin
      if (port_valid[port] || port_queue[port].size() > 0) return 1'b1;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (waiting[port].size() > 0) return 1'b1;
    end
    for (int port = 0; port < READS; port++) begin
      if (expect_q[port].size() > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drain();
    while (busy()) step();
    repeat (LAT + 1) step();
  endtask

  function automatic void start_case(input string name);
    case_name  = name;
    case_start = cycle;
    clear_counters();
    $display("case %s: started at cycle %0d", name, cycle);
  endfunction

  // Checks every case makes
  function automatic void finish_case();
    check(err_data == 0, $sformatf(
          "%s: read data match the memory model (%0d responses)", case_name, n_resp));
    check(err_missing == 0 && err_unexpected == 0, $sformatf(
          "%s: every response %0d cycles after the grant of its bank", case_name, BANK_LAT));
    check(err_ready == 0, $sformatf("%s: ready exactly while a slot is free", case_name));
    check(err_unknown == 0, $sformatf("%s: every read hits a written address", case_name));
    check(err_bank == 0, $sformatf("%s: at most one read answered per bank and cycle", case_name));
    check(max_wait <= FAIR_BOUND - 1, $sformatf(
          "%s: every request accepted within %0d cycles (longest wait %0d)",
          case_name,
          FAIR_BOUND,
          max_wait
          ));
    check(max_latency <= MAX_LAT, $sformatf(
          "%s: every read answered within %0d cycles (longest %0d)", case_name, MAX_LAT, max_latency
          ));
    check(err_reset_ready == 0 && err_reset_resp == 0, $sformatf(
          "%s: no ready and no late response in reset", case_name));
    $display("case %s: %0d reads, %0d writes, %0d cycles", case_name, n_reads, n_writes,
             cycle - case_start);
  endfunction

  function automatic int random_addr();
    return int'($urandom_range(BEATS - 1, 0));
  endfunction

  function automatic int random_gap();
    return ($urandom_range(1, 0) == 0) ? 0 : int'($urandom_range(3, 1));
  endfunction

  // Rate of one port from its first request to its last handshake
  function automatic real port_rate(input int port);
    if (last_fire[port] < first_valid[port] || first_valid[port] < 0) return 0.0;
    return real'(port_beats[port]) / real'(last_fire[port] - first_valid[port] + 1);
  endfunction

  // Find the handshake of one port in the log
  function automatic int fire_cycle(input int port, input int nth);
    int seen = 0;
    foreach (hs_log[index]) begin
      if (hs_log[index].port == port) begin
        if (seen == nth) return hs_log[index].cycle;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic beat_t resp_data(input int port, input int nth);
    int seen = 0;
    foreach (resp_log[index]) begin
      if (resp_log[index].port == port) begin
        if (seen == nth) return resp_log[index].data;
        seen++;
      end
    end
    return 'x;
  endfunction

  // ------------------------------------------------------------------
  // Cases
  // ------------------------------------------------------------------

  // Write every beat, the last four write ports at staggered phases, one per bank
  task automatic case_fill();
    int quarter = BEATS / BANKS;
    int first = WRITES - BANKS;
    start_case("fill");
    for (int lane = 0; lane < BANKS; lane++) begin
      for (int beat = 0; beat < quarter; beat++) begin
        push(READS + first + lane, (beat == 0) ? lane : 0, lane * quarter + beat, random_beat());
      end
    end
    drain();
    finish_case();
    check(model.size() == BEATS, $sformatf("fill: model holds all %0d beats", BEATS));
    for (int port = first; port < WRITES; port++) begin
      check(port_beats[READS+port] == quarter && port_rate(READS + port) == 1.0, $sformatf(
            "fill: write port %0d at %.3f beats a clock", port, port_rate(READS + port)));
    end
  endtask

  // Random traffic on every port, first in a narrow window, then over the whole range
  task automatic case_all_ports();
    int base = random_addr();
    start_case("all_ports");
    for (int port = 0; port < PORTS; port++) begin
      for (int item = 0; item < 1000; item++) begin
        push(port, random_gap(), base + int'($urandom_range(31, 0)), random_beat());
      end
    end
    drain();
    $display("case all_ports: narrow window done, %0d reads within %0d cycles of a write",
             n_hazards, LAT);
    check(n_hazards > 0, "all_ports: reads close behind writes to the same address occur");
    for (int port = 0; port < PORTS; port++) begin
      for (int item = 0; item < 1000; item++) begin
        push(port, random_gap(), random_addr(), random_beat());
      end
    end
    drain();
    finish_case();
    check(n_reads == READS * 2000 && n_writes == WRITES * 2000, $sformatf(
          "all_ports: every request completed (%0d reads, %0d writes)", n_reads, n_writes));
    $display("case all_ports: up to %0d handshakes in one cycle", max_beats);
  endtask

  // Every port on one bank
  task automatic case_bank_conflict();
    int bank = int'($urandom_range(BANKS - 1, 0));
    int base = random_addr() / BANKS;
    int first;
    int last;
    start_case("bank_conflict");
    for (int port = 0; port < PORTS; port++) begin
      for (int item = 0; item < 200; item++) begin
        push(port, ($urandom_range(3, 0) == 0) ? random_gap() : 0, (base + int'($urandom_range(15, 0
             ))) * BANKS + bank, random_beat());
      end
    end
    drain();
    finish_case();
    first = cycle;
    last  = 0;
    for (int port = 0; port < PORTS; port++) begin
      if (first_valid[port] >= 0 && first_valid[port] < first) first = first_valid[port];
      if (last_fire[port] > last) last = last_fire[port];
    end
    check(n_reads + n_writes == PORTS * 200, "bank_conflict: every request completed");
    check(last - first + 1 >= PORTS * 200 - PORTS * SLOTS, $sformatf(
          "bank_conflict: no more than one request a cycle beyond the slots (%0d cycles)",
          last - first + 1
          ));
    $display("case bank_conflict: bank %0d served %0d requests in %0d cycles", bank,
             n_reads + n_writes, last - first + 1);
  endtask

  // Reads right behind writes to the same address
  task automatic case_raw();
    int back_to_back = 0;
    int direct_bad = 0;
    int pairs = 0;
    int read_first = 0;
    int write_first = 0;
    int together = 0;
    start_case("raw");
    for (int round = 0; round < 150; round++) begin
      int addr;
      int write_port;
      int other_port;
      int read_port;
      int kind;
      beat_t old;
      beat_t first_data;
      beat_t second_data;
      addr = random_addr();
      write_port = READS + int'($urandom_range(WRITES - 1, 0));
      other_port = READS + (write_port - READS + 1 + int'($urandom_range(WRITES - 2, 0))) % WRITES;
      read_port = int'($urandom_range(READS - 1, 0));
      old = model[addr];
      first_data = random_beat();
      second_data = random_beat();
      kind = round % 3;
      hs_log.delete();
      resp_log.delete();
      if (kind == 0) begin
        push(write_port, 0, addr, first_data);
        push(read_port, 1, addr, 'x);
      end else if (kind == 1) begin
        push(write_port, 0, addr, first_data);
        push(other_port, 1, addr, second_data);
        push(read_port, 2, addr, 'x);
      end else begin
        push(write_port, 0, addr, first_data);
        push(read_port, 0, addr, 'x);
      end
      drain();
      if (kind == 0) begin
        pairs++;
        if (fire_cycle(read_port, 0) == fire_cycle(write_port, 0) + 1) back_to_back++;
        if (resp_data(read_port, 0) !== first_data) direct_bad++;
      end else if (kind == 1) begin
        pairs++;
        if (fire_cycle(
                other_port, 0
            ) == fire_cycle(
                write_port, 0
            ) + 1 && fire_cycle(
                read_port, 0
            ) == fire_cycle(
                other_port, 0
            ) + 1) begin
          back_to_back++;
        end
        if (resp_data(read_port, 0) !== second_data) direct_bad++;
      end else begin
        if (fire_cycle(read_port, 0) == fire_cycle(write_port, 0)) together++;
        if (fire_cycle(read_port, 0) <= fire_cycle(write_port, 0)) begin
          read_first++;
          if (resp_data(read_port, 0) !== old) direct_bad++;
        end else begin
          write_first++;
          if (resp_data(read_port, 0) !== first_data) direct_bad++;
        end
      end
    end
    finish_case();
    check(back_to_back == pairs, $sformatf(
          "raw: %0d of %0d sequences back to back", back_to_back, pairs));
    check(direct_bad == 0, "raw: each read returns the last write before it");
    check(together == 50, $sformatf(
          "raw: %0d of 50 read and write pairs accepted in one cycle", together));
    $display("case raw: pairs served read first %0d, write first %0d", read_first, write_first);
  endtask

  // Writes right behind reads of the same address
  task automatic case_war();
    int back_to_back = 0;
    int direct_bad = 0;
    start_case("war");
    for (int round = 0; round < 150; round++) begin
      int addr;
      int write_port;
      int read_port;
      int late_port;
      bit again;
      beat_t old;
      beat_t fresh;
      addr = random_addr();
      write_port = READS + int'($urandom_range(WRITES - 1, 0));
      read_port = int'($urandom_range(READS - 1, 0));
      late_port = (read_port + 1 + int'($urandom_range(READS - 2, 0))) % READS;
      old = model[addr];
      fresh = ~old;
      again = round[0];
      hs_log.delete();
      resp_log.delete();
      push(read_port, 0, addr, 'x);
      push(write_port, 1, addr, fresh);
      if (again) push(late_port, 2, addr, 'x);
      drain();
      if (fire_cycle(
              write_port, 0
          ) == fire_cycle(
              read_port, 0
          ) + 1 && (!again || fire_cycle(
              late_port, 0
          ) == fire_cycle(
              write_port, 0
          ) + 1)) begin
        back_to_back++;
      end
      if (resp_data(read_port, 0) !== old) direct_bad++;
      if (again && resp_data(late_port, 0) !== fresh) direct_bad++;
    end
    finish_case();
    check(back_to_back == 150, $sformatf("war: %0d of 150 sequences back to back", back_to_back));
    check(direct_bad == 0, "war: a read returns the data from before a later write");
  endtask

  // All ports saturating one bank, then with random gaps
  task automatic case_fairness();
    int bank = int'($urandom_range(BANKS - 1, 0));
    int saturated_wait;
    start_case("fairness");
    for (int port = 0; port < PORTS; port++) begin
      for (int item = 0; item < 300; item++) begin
        push(port, 0, random_addr() / BANKS * BANKS + bank, random_beat());
      end
    end
    drain();
    saturated_wait = max_wait;
    $display("case fairness: longest wait with all ports saturating bank %0d: %0d cycles", bank,
             saturated_wait);
    for (int port = 0; port < PORTS; port++) begin
      for (int item = 0; item < 300; item++) begin
        push(port, ($urandom_range(2, 0) == 0) ? int'($urandom_range(2, 1)) : 0,
             random_addr() / BANKS * BANKS + bank, random_beat());
      end
    end
    drain();
    finish_case();
    check(n_reads + n_writes == PORTS * 600, "fairness: every request completed");
    $display("case fairness: longest wait %0d cycles, bound %0d", max_wait, FAIR_BOUND - 1);
  endtask

  // Streams of consecutive beats at the four bank phases
  task automatic stream_run(input int ports[4]);
    int base = random_addr() / BANKS * BANKS;
    for (int lane = 0; lane < 4; lane++) begin
      for (int beat = 0; beat < STREAM_BEATS; beat++) begin
        push(ports[lane], 0, base + lane * 1000 + lane + beat, random_beat());
      end
    end
    drain();
    for (int lane = 0; lane < 4; lane++) begin
      check(port_beats[ports[lane]] == STREAM_BEATS && port_rate(ports[lane]) == 1.0, $sformatf(
            "full_rate: port %0d at %.3f beats a clock", ports[lane], port_rate(ports[lane])));
      port_beats[ports[lane]]  = 0;
      first_valid[ports[lane]] = -1;
      last_fire[ports[lane]]   = -1;
    end
  endtask

  task automatic case_full_rate();
    start_case("full_rate");
    stream_run('{0, 2, 3, 5});
    stream_run('{1, 4, READS + 0, READS + 3});
    stream_run('{READS + 1, READS + 2, READS + 3, READS + 0});
    stream_run('{4, 5, READS + 1, READS + 4});
    stream_run('{READS + 4, READS + 0, READS + 2, 3});
    finish_case();
    check(max_wait == 0, $sformatf("full_rate: no stream waited (longest wait %0d)", max_wait));
  endtask

  // Reset during random traffic, then requests in the first cycle after it
  task automatic case_reset_mid_traffic();
    int first_ok = 0;
    int first_tries = 0;
    int readback_bad = 0;
    int held_rounds = 0;
    start_case("reset_mid_traffic");
    for (int round = 0; round < 30; round++) begin
      int base;
      int low;
      bit hold;
      base = random_addr();
      hold = round[0];
      low  = 1 + round % 3;
      for (int port = 0; port < PORTS; port++) begin
        for (int item = 0; item < 100; item++) begin
          push(port, random_gap(), base + int'($urandom_range(31, 0)), random_beat());
        end
      end
      repeat (int'($urandom_range(120, 20))) step();

      // Enter reset, the requesters with it or holding their requests
      rst_n = 1'b0;
      if (!hold) drop_requests();
      repeat (low) step();
      rst_n = 1'b1;

      if (hold) begin
        held_rounds++;
        drain();
      end else begin
        int last_addr = last_written.addr;
        int read_ports[2];
        int write_ports[2];
        int banks[4];
        int addrs[4];
        beat_t last_data = last_written.data;
        read_ports[0]  = int'($urandom_range(READS - 1, 0));
        read_ports[1]  = (read_ports[0] + 1) % READS;
        write_ports[0] = READS + int'($urandom_range(WRITES - 1, 0));
        write_ports[1] = READS + (write_ports[0] - READS + 1) % WRITES;
        for (int lane = 0; lane < 4; lane++) banks[lane] = (bank_of(last_addr) + lane) % BANKS;
        addrs[0] = last_addr;
        for (int lane = 1; lane < 4; lane++) begin
          addrs[lane] = random_addr() / BANKS * BANKS + banks[lane];
        end
        hs_log.delete();
        resp_log.delete();
        push(read_ports[0], 0, addrs[0], 'x);
        push(read_ports[1], 0, addrs[1], 'x);
        push(write_ports[0], 0, addrs[2], random_beat());
        push(write_ports[1], 0, addrs[3], random_beat());
        drain();
        first_tries++;
        if (fire_cycle(
                read_ports[0], 0
            ) == release_cycle && fire_cycle(
                read_ports[1], 0
            ) == release_cycle && fire_cycle(
                write_ports[0], 0
            ) == release_cycle && fire_cycle(
                write_ports[1], 0
            ) == release_cycle) begin
          first_ok++;
        end
        if (resp_data(read_ports[0], 0) !== last_data) readback_bad++;
      end
    end
    finish_case();
    check(first_tries > 0 && first_ok == first_tries, $sformatf(
          "reset_mid_traffic: four requests accepted in the first cycle after reset (%0d of %0d)",
          first_ok,
          first_tries
          ));
    check(readback_bad == 0, "reset_mid_traffic: the last write granted before reset is kept");
    $display("case reset_mid_traffic: %0d writes still waiting at reset were dropped",
             dropped_writes);
    check(held_rounds > 0 && reset_held_cycles > 0, $sformatf(
          "reset_mid_traffic: requests held through reset in %0d rounds", held_rounds));
  endtask

  // Requests held through a long reset with reads in flight
  task automatic case_reset_ready();
    int in_flight;
    start_case("reset_ready");
    for (int port = 0; port < PORTS; port++) begin
      for (int item = 0; item < 40; item++) begin
        push(port, 0, random_addr() / BANKS * BANKS + port % 2, random_beat());
      end
    end
    repeat (12) step();
    in_flight = 0;
    for (int port = 0; port < READS; port++) in_flight += expect_q[port].size();
    rst_n = 1'b0;
    repeat (20) step();
    rst_n = 1'b1;
    drain();
    finish_case();
    check(in_flight > 0, $sformatf("reset_ready: %0d reads in flight at reset", in_flight));
    check(reset_cycles == 20 && reset_held_cycles == 20, $sformatf(
          "reset_ready: requests held in all %0d reset cycles", reset_held_cycles));
    check(n_reads + n_writes > 0 && n_resp > 0, "reset_ready: traffic completes after reset");
  endtask

  // ------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------

  string all_cases[$] = '{
      "all_ports",
      "bank_conflict",
      "raw",
      "war",
      "fairness",
      "full_rate",
      "reset_mid_traffic",
      "reset_ready"
  };
  string chosen[$];

  function automatic void parse_cases(input string text);
    int start = 0;
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text[index] == ",") begin
        if (index > start) chosen.push_back(text.substr(start, index - 1));
        start = index + 1;
      end
    end
  endfunction

  initial begin
    int seed;
    string text;
    clear_counters();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("CASES=%s", text)) parse_cases(text);
    if (chosen.size() == 0) chosen = all_cases;
    $display("tb_spad: SPAD_KIB %0d, %0d beats, seed %0d", SPAD_KIB, BEATS, seed);

    // Hold random requests through the power-on reset
    @(posedge clk);
    #1;
    for (int port = 0; port < PORTS; port++) push(port, 0, random_addr(), random_beat());
    repeat (5) step();
    drop_requests();
    step();
    rst_n = 1'b1;
    check(err_reset_ready == 0, "power-on: no ready in reset while requests are held");

    // Give every beat a known value first
    case_fill();

    foreach (chosen[index]) begin
      case (chosen[index])
        "all_ports": case_all_ports();
        "bank_conflict": case_bank_conflict();
        "raw": case_raw();
        "war": case_war();
        "fairness": case_fairness();
        "full_rate": case_full_rate();
        "reset_mid_traffic": case_reset_mid_traffic();
        "reset_ready": case_reset_ready();
        default: check(1'b0, $sformatf("unknown case %s", chosen[index]));
      endcase
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
