// Two-chain solver unit testbench

module rtm_iter_pair_tb #(
    parameter integer STAGES  = 4,
    parameter integer CHAIN_W = 20
);

  // verilator lint_off UNUSEDPARAM
  `include "rtm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  import "DPI-C" function int iter_case_setup(
    input int width,
    input int height,
    input int du_mode,
    input int g_mode,
    input int unsigned seed,
    input int iterations
  );
  import "DPI-C" function int unsigned iter_du(input int index);
  import "DPI-C" function longint unsigned iter_g(input int index);
  import "DPI-C" function int unsigned iter_expect(
    input int iterations,
    input int index
  );
  import "DPI-C" function longint unsigned iter_expect_sum();
  import "DPI-C" function void iter_window(
    input int x0,
    input int width
  );
  import "DPI-C" function longint unsigned iter_column_sum(
    input int lo,
    input int hi
  );
  import rtm_iter_tb_cases::*;

  localparam int DU_ZERO = 0;
  localparam int DU_SMALL = 1;
  localparam int DU_FULL = 2;
  localparam int DU_TINY = 3;
  localparam int G_TYPICAL = 0;
  localparam int G_FLAT = 1;
  localparam int G_STEEP = 2;
  localparam int G_RANDOM = 3;
  localparam int G_EXPONENTS = 4;

  // Pairing of the input transfers
  localparam int PAIRS = 0;
  localparam int SINGLES = 1;
  localparam int MIXED = 2;

  // Ready patterns of the record lanes
  localparam int READY_DRAWN = 0;
  localparam int READY_RUNS = 1;
  localparam int READY_TOGGLE = 2;

  // Stage latency in enables and the lead of G over du, which set the skew
  // of a chain's output behind its input
  localparam int LATENCY = 20;
  localparam int LEAD = 13;
  localparam int PAIR_W = 2 * (((CHAIN_W - STAGES) / 8) * 8);

  // Cycles the unit may add to the chain fill in the rate cases
  localparam int RATE_SLACK = 32;
  localparam longint WATCHDOG = 64'd5_000_000;
  localparam int MAX_ROWS = 4096;

  reg clk;
  reg rst_n;
  reg clear;
  reg pass_start;
  reg [RTM_PCFG_W-1:0] pcfg;

  reg s_du_valid;
  wire s_du_ready;
  reg [63:0] s_du_data;
  reg s_du_two;
  reg s_du_eol;
  reg s_du_eof;
  reg s_grad_valid;
  wire s_grad_ready;
  reg [127:0] s_grad_data;
  reg s_grad_two;
  reg s_grad_eol;
  reg s_grad_eof;
  wire m_rec_valid;
  reg m_rec_ready;
  wire [95:0] m_rec_data;
  wire m_rec_eol;
  wire m_rec_eof;
  wire m_rec1_valid;
  reg m_rec1_ready;
  wire [31:0] m_rec1_data;
  wire m_rec1_eol;
  wire m_rec1_eof;
  wire [47:0] acc_sum;
  wire acc_valid;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  rtm_iter #(
      .CHAINS (2),
      .STAGES (STAGES),
      .CHAIN_W(CHAIN_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_du_valid  (s_du_valid),
      .s_du_ready  (s_du_ready),
      .s_du_data   (s_du_data),
      .s_du_two    (s_du_two),
      .s_du_eol    (s_du_eol),
      .s_du_eof    (s_du_eof),
      .s_grad_valid(s_grad_valid),
      .s_grad_ready(s_grad_ready),
      .s_grad_data (s_grad_data),
      .s_grad_two  (s_grad_two),
      .s_grad_eol  (s_grad_eol),
      .s_grad_eof  (s_grad_eof),
      .m_rec_valid (m_rec_valid),
      .m_rec_ready (m_rec_ready),
      .m_rec_data  (m_rec_data),
      .m_rec_eol   (m_rec_eol),
      .m_rec_eof   (m_rec_eof),
      .m_rec1_valid(m_rec1_valid),
      .m_rec1_ready(m_rec1_ready),
      .m_rec1_data (m_rec1_data),
      .m_rec1_eol  (m_rec1_eol),
      .m_rec1_eof  (m_rec1_eof),
      .acc_sum     (acc_sum),
      .acc_valid   (acc_valid)
  );

  // Pass state, written by the sequence at the falling edge. Each expected
  // lane entry holds the window index in bits 29:0, eol in bit 30 and eof in
  // bit 31.
  int n_pix;
  int width_now;
  int lane0[];
  int lane1[];
  int step_at[];
  longint unsigned sum_now;
  bit tb_restart;
  bit du_run;
  bit g_run;
  bit rec_run;
  bit bypass_now;
  bit g_zero_now;
  bit du_forbid;
  bit g_forbid;
  bit acc_forbid;
  bit acc_watch;
  int du_pct;
  int g_pct;
  int rec0_pct;
  int rec1_pct;
  int ready_mode;
  int unsigned seed_now;
  int unsigned run_seed;

  // Progress, each counter in one clocked block
  longint cycle;
  int du_idx;
  int g_idx;
  int du_step;
  int g_step;
  int rec0_idx;
  int rec1_idx;
  int rec_errors;
  int hold_errors;
  int acc_errors;
  int forbid_count;
  longint first_in;
  longint last_out;
  longint first_out;
  longint eol0_at[MAX_ROWS];
  longint eol1_at[MAX_ROWS];
  int eol0_rows;
  int eol1_rows;
  int unsigned du_rng;
  int unsigned g_rng;
  int unsigned rec0_rng;
  int unsigned rec1_rng;

  // Case totals
  int passed;
  int failed;
  int known;
  int delta_cases;

  function automatic int unsigned xorshift(input int unsigned x);
    int unsigned y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int ceil8(input int x);
    return ((x + 7) / 8) * 8;
  endfunction

  function automatic bit is_iterating(input int kind);
    return kind == int'(RTM_PASS_SOLVE0) || kind == int'(RTM_PASS_SOLVE) ||
        kind == int'(RTM_PASS_FINAL);
  endfunction

  function automatic bit reads_du_of(input int kind, input bit du_zero);
    return kind == int'(RTM_PASS_PROP) ||
        (is_iterating(kind) && kind != int'(RTM_PASS_SOLVE0) && !du_zero);
  endfunction

  function automatic bit reads_g_of(input int kind, input bit g_read);
    return is_iterating(kind) || kind == int'(RTM_PASS_GRAD) ||
        (kind == int'(RTM_PASS_PROP) && g_read);
  endfunction

  // Tell whether the sequencer splits a pass of read width w
  function automatic bit split_of(input int kind, input int w, input int core_lo,
                                  input int core_hi);
    int cut;
    cut = ceil8((w + 1) / 2);
    return is_iterating(
        kind
    ) && w > 8 && core_lo <= min2(
        core_hi, cut - 1
    ) && max2(
        core_lo, cut
    ) <= core_hi;
  endfunction

  // Find a name in the +KNOWN= list of known failures
  function automatic bit is_known(input string name);
    string list;
    string item;
    if (!$value$plusargs("KNOWN=%s", list)) return 1'b0;
    item = "";
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (item == name) return 1'b1;
        item = "";
      end else begin
        item = {item, string'(list[i])};
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog: %0d cycles without finishing the sequence", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Drive du, one or two pixels a transfer, holding each until taken
  always @(posedge clk) begin
    int next;
    int step;
    int unsigned rng;
    rng = tb_restart ? (seed_now ^ 32'h9e37_79b9) | 1 : xorshift(du_rng);
    du_rng <= rng;
    next = tb_restart ? 0 : du_idx;
    if (s_du_valid && s_du_ready) next = next + du_step;
    du_idx <= next;
    if (!du_run) begin
      s_du_valid <= 1'b0;
    end else if (s_du_valid && !s_du_ready) begin
      s_du_valid <= 1'b1;
    end else if (next < n_pix && int'(rng % 100) < du_pct) begin
      step = step_at[next];
      s_du_valid <= 1'b1;
      s_du_two <= step == 2;
      s_du_data[31:0] <= iter_du(next);
      s_du_data[63:32] <= (step == 2) ? iter_du(next + 1) : rng;
      s_du_eol <= (next + step) % width_now == 0;
      s_du_eof <= next + step == n_pix;
      du_step <= step;
    end else begin
      s_du_valid <= 1'b0;
    end
  end

  // Drive G the same way, with its own gaps
  always @(posedge clk) begin
    int next;
    int step;
    int unsigned rng;
    rng = tb_restart ? (seed_now ^ 32'h7f4a_7c15) | 1 : xorshift(g_rng);
    g_rng <= rng;
    next = tb_restart ? 0 : g_idx;
    if (s_grad_valid && s_grad_ready) next = next + g_step;
    g_idx <= next;
    if (!g_run) begin
      s_grad_valid <= 1'b0;
    end else if (s_grad_valid && !s_grad_ready) begin
      s_grad_valid <= 1'b1;
    end else if (next < n_pix && int'(rng % 100) < g_pct) begin
      step = step_at[next];
      s_grad_valid <= 1'b1;
      s_grad_two <= step == 2;
      s_grad_data[63:0] <= iter_g(next);
      s_grad_data[127:64] <= (step == 2) ? iter_g(next + 1) : {rng, ~rng};
      s_grad_eol <= (next + step) % width_now == 0;
      s_grad_eof <= next + step == n_pix;
      g_step <= step;
    end else begin
      s_grad_valid <= 1'b0;
    end
  end

  // Count ready on a stream the pass must not read
  always @(posedge clk) begin
    if (tb_restart) begin
      forbid_count <= 0;
    end else if ((du_forbid && s_du_ready) || (g_forbid && s_grad_ready)) begin
      forbid_count <= forbid_count + 1;
    end
  end

  // Note the first input transfer of the pass
  always @(posedge clk) begin
    if (tb_restart) begin
      first_in <= -1;
    end else if (first_in < 0 && ((s_du_valid && s_du_ready) || (s_grad_valid && s_grad_ready))) begin
      first_in <= cycle;
    end
  end

  // Take records on both lanes and compare them with the model
  always @(posedge clk) begin
    int unsigned rng0;
    int unsigned rng1;
    int found;
    bit ready0;
    bit ready1;
    rng0 = tb_restart ? (seed_now ^ 32'h1234_5679) | 1 : xorshift(rec0_rng);
    rng1 = tb_restart ? (seed_now ^ 32'h5bd1_e995) | 1 : xorshift(rec1_rng);
    rec0_rng <= rng0;
    rec1_rng <= rng1;
    ready0 = int'(rng0 % 100) < rec0_pct;
    ready1 = int'(rng1 % 100) < rec1_pct;

    // Hold ready for runs of about eight clocks, or toggle the lanes in turn
    if (ready_mode == READY_RUNS) begin
      ready0 = (rng0[15:13] == 3'd0) ? int'((rng0 >> 16) % 100) < rec0_pct : m_rec_ready;
      ready1 = (rng1[15:13] == 3'd0) ? int'((rng1 >> 16) % 100) < rec1_pct : m_rec1_ready;
    end else if (ready_mode == READY_TOGGLE) begin
      ready0 = !m_rec_ready;
      ready1 = m_rec_ready;
    end
    m_rec_ready <= rec_run && ready0;
    m_rec1_ready <= rec_run && ready1;
    found = 0;
    if (tb_restart) begin
      rec0_idx   <= 0;
      rec1_idx   <= 0;
      rec_errors <= 0;
      eol0_rows  <= 0;
      eol1_rows  <= 0;
      first_out  <= -1;
      last_out   <= -1;
    end else begin
      if (m_rec_valid && m_rec_ready) begin
        if (rec0_idx >= lane0.size()) begin
          found++;
          if (rec_errors < 8)
            $display("  m_rec record %0d beyond the %0d expected", rec0_idx, lane0.size());
        end else begin
          int index;
          int unsigned exp_du;
          longint unsigned exp_g;
          bit exp_eol;
          bit exp_eof;
          index   = lane0[rec0_idx] & 32'h3fff_ffff;
          exp_eol = lane0[rec0_idx][30];
          exp_eof = lane0[rec0_idx][31];
          exp_du  = bypass_now ? iter_du(index) : iter_expect(STAGES, index);
          exp_g   = g_zero_now ? 64'd0 : iter_g(index);
          if (m_rec_data[RTM_REC_FLOW_LSB+:32] !== exp_du || m_rec_data[RTM_REC_G_LSB+:64] !== exp_g ||
              m_rec_eol !== exp_eol || m_rec_eof !== exp_eof) begin
            found++;
            if (rec_errors < 8) begin
              $display(
                  "  m_rec record %0d, pixel (%0d, %0d): du %08h expected %08h, G %016h expected %016h, eol %0b/%0b eof %0b/%0b",
                  rec0_idx, index % width_now, index / width_now, m_rec_data[31:0], exp_du,
                  m_rec_data[95:32], exp_g, m_rec_eol, exp_eol, m_rec_eof, exp_eof);
            end
          end
        end
        rec0_idx <= rec0_idx + 1;
      end
      if (m_rec1_valid && m_rec1_ready) begin
        if (rec1_idx >= lane1.size()) begin
          found++;
          if (rec_errors < 8)
            $display("  m_rec1 record %0d beyond the %0d expected", rec1_idx, lane1.size());
        end else begin
          int index;
          int unsigned exp_du;
          bit exp_eol;
          bit exp_eof;
          index   = lane1[rec1_idx] & 32'h3fff_ffff;
          exp_eol = lane1[rec1_idx][30];
          exp_eof = lane1[rec1_idx][31];
          exp_du  = iter_expect(STAGES, index);
          if (m_rec1_data !== exp_du || m_rec1_eol !== exp_eol || m_rec1_eof !== exp_eof) begin
            found++;
            if (rec_errors < 8) begin
              $display(
                  "  m_rec1 record %0d, pixel (%0d, %0d): du %08h expected %08h, eol %0b/%0b eof %0b/%0b",
                  rec1_idx, index % width_now, index / width_now, m_rec1_data, exp_du, m_rec1_eol,
                  exp_eol, m_rec1_eof, exp_eof);
            end
          end
        end
        rec1_idx <= rec1_idx + 1;
      end
      if (m_rec_valid && m_rec_ready && m_rec_eol) begin
        if (eol0_rows < MAX_ROWS) eol0_at[eol0_rows] <= cycle;
        eol0_rows <= eol0_rows + 1;
      end
      if (m_rec1_valid && m_rec1_ready && m_rec1_eol) begin
        if (eol1_rows < MAX_ROWS) eol1_at[eol1_rows] <= cycle;
        eol1_rows <= eol1_rows + 1;
      end
      if ((m_rec_valid && m_rec_ready) || (m_rec1_valid && m_rec1_ready)) begin
        if (first_out < 0) first_out <= cycle;
        last_out <= cycle;
      end
      rec_errors <= rec_errors + found;
    end
  end

  // Hold each output record until it is taken
  reg held0_reg;
  reg held1_reg;
  reg [97:0] last0_reg;
  reg [33:0] last1_reg;
  always @(posedge clk) begin
    int found;
    found = 0;
    if (tb_restart) begin
      hold_errors <= 0;
    end else begin
      if (held0_reg && (!m_rec_valid || {m_rec_data, m_rec_eol, m_rec_eof} !== last0_reg)) found++;
      if (held1_reg && (!m_rec1_valid || {m_rec1_data, m_rec1_eol, m_rec1_eof} !== last1_reg))
        found++;
      if (found != 0 && hold_errors < 4)
        $display("  output record dropped or changed before it was taken");
      hold_errors <= hold_errors + found;
    end
    held0_reg <= rst_n && !clear && m_rec_valid && !m_rec_ready;
    held1_reg <= rst_n && !clear && m_rec1_valid && !m_rec1_ready;
    last0_reg <= {m_rec_data, m_rec_eol, m_rec_eof};
    last1_reg <= {m_rec1_data, m_rec1_eol, m_rec1_eof};
  end

  // Hold the change sum to its final value whenever acc_valid is high
  always @(posedge clk) begin
    if (tb_restart) begin
      acc_errors <= 0;
    end else if (acc_valid && (acc_forbid || (acc_watch && 64'(acc_sum) != sum_now))) begin
      if (acc_errors == 0) begin
        if (acc_forbid) $display("  acc_valid high in a pass that does not iterate");
        else $display("  acc_valid with change sum %0d, expected %0d", acc_sum, sum_now);
      end
      acc_errors <= acc_errors + 1;
    end
  end

  // Quiet outputs after clear and reset, and a change sum final only once the
  // pass has taken its last input. The cycle of pass_start still belongs to
  // the pass before it, so it is not checked here.
  int settle_cycles;
  int carried_errors;
  int quiet_mark;
  int quiet_errors;
  int acc_rises;
  int started_pixels;
  bit after_clear_reg;
  bit in_pass_reg;
  bit acc_high_reg;
  always @(posedge clk) begin
    bit inputs_done;
    int found;
    found = 0;
    inputs_done = (du_forbid || du_idx >= started_pixels) && (g_forbid || g_idx >= started_pixels);
    if (after_clear_reg) begin
      if (m_rec_valid || m_rec1_valid || acc_valid) begin
        found++;
        if (quiet_errors < 8)
          $display("  cycle %0d: m_rec_valid %0b, m_rec1_valid %0b, acc_valid %0b before a pass start",
                   cycle, m_rec_valid, m_rec1_valid, acc_valid);
      end
    end else if (in_pass_reg && !pass_start) begin
      if (acc_valid && !inputs_done) begin
        found++;
        if (quiet_errors < 8)
          $display("  cycle %0d: acc_valid with %0d of %0d du and %0d of %0d G pixels taken",
                   cycle, du_idx, started_pixels, g_idx, started_pixels);
      end else if (acc_valid && !acc_forbid && 64'(acc_sum) != sum_now) begin
        found++;
        if (quiet_errors < 8)
          $display("  cycle %0d: acc_valid with change sum %0d, expected %0d", cycle, acc_sum,
                   sum_now);
      end
      if (!acc_valid && acc_high_reg) begin
        found++;
        if (quiet_errors < 8)
          $display("  cycle %0d: acc_valid fell before the next pass start", cycle);
      end
      if (acc_valid && !acc_high_reg) acc_rises <= acc_rises + 1;
    end
    quiet_errors <= quiet_errors + found;

    // Track the state for the next cycle
    acc_high_reg <= acc_valid;
    if (!rst_n || clear) begin
      after_clear_reg <= 1'b1;
      in_pass_reg <= 1'b0;
      acc_high_reg <= 1'b0;
    end else if (pass_start) begin
      after_clear_reg <= 1'b0;
      in_pass_reg <= 1'b1;
      acc_high_reg <= 1'b0;
      acc_rises <= 0;
    end
  end

  task automatic report(input string name, input int case_errors);
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else if (is_known(name)) begin
      known++;
      $display("KNOWN FAIL %s (%0d errors)", name, case_errors);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, case_errors);
    end
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    du_run = 1'b0;
    g_run = 1'b0;
    rec_run = 1'b0;
    acc_watch = 1'b0;
    acc_forbid = 1'b0;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
  endtask

  // Lay out the transfers of a frame, pairs never crossing a row end
  task automatic plan_transfers(input int width, input int height, input int pairing,
                                input int unsigned seed);
    int unsigned rng;
    int x;
    rng = seed | 1;
    step_at = new[width * height];
    for (int y = 0; y < height; y++) begin
      x = 0;
      while (x < width) begin
        int step;
        rng = xorshift(rng);
        step = (x + 1 < width && (pairing == PAIRS || (pairing == MIXED && rng[4]))) ? 2 : 1;
        step_at[y*width+x] = step;
        if (step == 2) step_at[y*width+x+1] = 0;
        x += step;
      end
    end
  endtask

  // List the records of each lane in the order they must leave
  task automatic plan_lanes(input int kind, input int width, input int height, input int core_lo,
                            input int core_hi, input bit split, input int cut);
    int lo0;
    int hi0;
    int lo1;
    int hi1;
    int n;
    if (split && kind == int'(RTM_PASS_SOLVE)) begin
      lo0 = core_lo;
      hi0 = min2(core_hi, cut - 1);
      lo1 = max2(core_lo, cut);
      hi1 = core_hi;
    end else begin
      lo0 = core_lo;
      hi0 = core_hi;
      lo1 = 0;
      hi1 = -1;
    end
    lane0 = new[(hi0 - lo0 + 1) * height];
    lane1 = new[(hi1 >= lo1) ? (hi1 - lo1 + 1) * height : 0];
    n = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = lo0; x <= hi0; x++) begin
        lane0[n] = y * width + x;
        if (x == hi0) lane0[n][30] = 1'b1;
        if (x == hi0 && y == height - 1) lane0[n][31] = 1'b1;
        n++;
      end
    end
    n = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = lo1; x <= hi1; x++) begin
        lane1[n] = y * width + x;
        if (x == hi1) lane1[n][30] = 1'b1;
        if (x == hi1 && y == height - 1) lane1[n][31] = 1'b1;
        n++;
      end
    end
  endtask

  // Build a level in the model, whole or as the source of its stripes
  task automatic setup_level(input int kind, input bit du_zero, input int width, input int height,
                             input int du_mode, input int g_mode, input int unsigned seed);
    n_pix = iter_case_setup(
        width,
        height,
        reads_du_of(
            kind, du_zero
        ) ? du_mode : DU_ZERO,
        g_mode,
        seed,
        is_iterating(
            kind) ? STAGES : 0
    );
    if (n_pix < 0) begin
      failed++;
      $display("FAIL model_column_sums (the column sums miss the model's change sum)");
      n_pix = width * height;
    end
  endtask

  // Describe the division of a pass and count the awkward ones
  task automatic describe_split(input int width, input int core_lo, input int core_hi,
                                input int cut);
    int e0;
    int b1;
    int delta0;
    int delta1;
    e0 = min2(width, cut + STAGES);
    b1 = max2(0, cut - STAGES);
    delta0 = (STAGES * (1 + LATENCY) + LEAD - 1) % e0;
    delta1 = (STAGES * (1 + LATENCY) + LEAD - 1) % (width - b1);
    if (delta0 != 0 && delta1 != 0 && e0 != width - b1) delta_cases++;
    $display(
        "  split at %0d: chain 0 reads 0 to %0d, core %0d to %0d, delta %0d; chain 1 reads %0d to %0d, core %0d to %0d, delta %0d",
        cut, e0 - 1, core_lo, min2(core_hi, cut - 1), delta0, b1, width - 1, max2(core_lo, cut),
        core_hi, delta1);
  endtask

  // Configure and start a pass on the case set up last
  task automatic launch_pass(input int kind, input bit du_zero, input bit g_read, input int width,
                             input int height, input bit striped, input bit [11:0] sx0,
                             input int core_lo, input int core_hi, input int pairing,
                             input int in_du, input int in_g, input int out0, input int out1,
                             input int unsigned seed);
    @(negedge clk);
    launch_start(kind, du_zero, g_read, width, height, striped, sx0, core_lo, core_hi, pairing,
                 in_du, in_g, out0, out1, seed);
    launch_follow(kind);
  endtask

  // Raise pass_start at this falling edge with the pass's configuration
  task automatic launch_start(input int kind, input bit du_zero, input bit g_read, input int width,
                              input int height, input bit striped, input bit [11:0] sx0,
                              input int core_lo, input int core_hi, input int pairing,
                              input int in_du, input int in_g, input int out0, input int out1,
                              input int unsigned seed);
    bit split;
    int cut;
    bit [11:0] sw;
    int g_pairing;
    split = split_of(kind, width, core_lo, core_hi);
    cut = split ? ceil8((width + 1) / 2) : 0;
    sw = 12'(core_hi - core_lo + 1);
    if (split) describe_split(width, core_lo, core_hi, cut);
    else if (is_iterating(kind)) $display("  not split, chain 0 alone");

    // G from the gradient unit comes one pixel a transfer
    g_pairing = (kind == int'(RTM_PASS_SOLVE0) || kind == int'(RTM_PASS_GRAD)) ? SINGLES : pairing;
    if (reads_du_of(kind, du_zero)) plan_transfers(width, height, pairing, seed);
    else plan_transfers(width, height, g_pairing, seed);
    plan_lanes(kind, width, height, core_lo, core_hi, split, cut);

    pcfg = '0;
    pcfg[RTM_PCFG_KIND_LSB+:3] = kind[2:0];
    pcfg[RTM_PCFG_WIDTH_LSB+:RTM_DIM_W] = width[RTM_DIM_W-1:0];
    pcfg[RTM_PCFG_HEIGHT_LSB+:RTM_DIM_W] = height[RTM_DIM_W-1:0];
    pcfg[RTM_PCFG_DU_ZERO_BIT] = du_zero;
    pcfg[RTM_PCFG_G_READ_BIT] = g_read;
    if (striped) begin
      pcfg[RTM_PCFG_STRIPED_BIT] = 1'b1;
      pcfg[RTM_PCFG_SX0_LSB+:RTM_DIM_W] = sx0;
      pcfg[RTM_PCFG_SW_LSB+:RTM_DIM_W] = sw;
      pcfg[RTM_PCFG_CORE_LO_LSB+:RTM_DIM_W] = core_lo[RTM_DIM_W-1:0];
      pcfg[RTM_PCFG_CORE_HI_LSB+:RTM_DIM_W] = core_hi[RTM_DIM_W-1:0];
    end
    pcfg[RTM_PCFG_SPLIT_BIT] = split;
    pcfg[RTM_PCFG_CUT_LSB+:RTM_DIM_W] = cut[RTM_DIM_W-1:0];
    pass_start = 1'b1;
    n_pix = width * height;
    started_pixels = n_pix;
    width_now = width;
    bypass_now = kind == int'(RTM_PASS_PROP) || kind == int'(RTM_PASS_GRAD);
    g_zero_now = !reads_g_of(kind, g_read);
    du_forbid = !reads_du_of(kind, du_zero);
    g_forbid = !reads_g_of(kind, g_read);
    acc_forbid = !is_iterating(kind);
    acc_watch = 1'b0;
    du_pct = in_du;
    g_pct = in_g;
    rec0_pct = out0;
    rec1_pct = out1;
    seed_now = seed + 32'd7919 * run_seed;
    tb_restart = 1'b1;
  endtask

  // Drop pass_start and let the streams of the pass run
  task automatic launch_follow(input int kind);
    @(negedge clk);
    pass_start = 1'b0;
    tb_restart = 1'b0;
    du_run = !du_forbid;
    g_run = !g_forbid;
    rec_run = 1'b1;
    @(negedge clk);
    acc_watch = is_iterating(kind);
  endtask

  // Wait for both lanes to finish and check everything around the pass.
  // Measure 1 times a pure SOLVE pass against the wider column range, 2 the
  // joined records at one a clock. The bound on the whole pass is reported as
  // a case of its own, named with _fill.
  task automatic finish_pass(input string name, input int kind, input int width, input int height,
                             input int measure);
    longint limit;
    int budget;
    int extra;
    int n0;
    int n1;
    n0 = lane0.size();
    n1 = lane1.size();
    extra = 0;
    budget = 12 * (n_pix + STAGES * (CHAIN_W + 24)) + 4000;
    limit = cycle + longint'(budget);
    while ((rec0_idx < n0 || rec1_idx < n1) && cycle < limit) @(negedge clk);
    if (rec0_idx < n0 || rec1_idx < n1) begin
      extra++;
      $display(
          "  timed out with %0d of %0d records on m_rec and %0d of %0d on m_rec1, %0d du and %0d G pixels taken",
          rec0_idx, n0, rec1_idx, n1, du_idx, g_idx);
    end
    if (!du_forbid && du_idx != n_pix) begin
      extra++;
      $display("  %0d du pixels taken, expected %0d", du_idx, n_pix);
    end
    if (!g_forbid && g_idx != n_pix) begin
      extra++;
      $display("  %0d G pixels taken, expected %0d", g_idx, n_pix);
    end
    if (is_iterating(kind) && rec0_idx == n0 && rec1_idx == n1) begin
      longint acc_limit;
      acc_limit = cycle + 64;
      while (!acc_valid && cycle < acc_limit) @(negedge clk);
      if (!acc_valid) begin
        extra++;
        $display("  acc_valid did not rise");
      end else if (64'(acc_sum) != sum_now) begin
        extra++;
        $display("  change sum %0d, expected %0d", acc_sum, sum_now);
      end else begin
        $display("  change sum %0d matches", acc_sum);
      end
    end
    repeat (settle_cycles) @(negedge clk);
    du_run = 1'b0;
    g_run  = 1'b0;
    if (acc_rises != (is_iterating(kind) ? 1 : 0)) begin
      extra++;
      $display("  acc_valid rose %0d times in the pass, expected %0d", acc_rises,
               is_iterating(kind) ? 1 : 0);
    end
    if (forbid_count != 0) begin
      extra++;
      $display("  ready raised %0d times on a stream the pass does not read", forbid_count);
    end
    if (rec0_idx > n0 || rec1_idx > n1) begin
      extra++;
      $display("  %0d and %0d records after the frame on m_rec and m_rec1", rec0_idx - n0,
               rec1_idx - n1);
    end
    if (measure != 0 && rec0_idx == n0 && rec1_idx == n1) begin
      int wide;
      int cut;
      int first_row;
      int last_row;
      int row_cycles;
      int fill_errors;
      longint span;
      longint steady;
      longint allowed;
      longint fill;
      int cycles;
      bit on_lane1;
      cut = ceil8((width + 1) / 2);
      wide = split_of(kind, width, 0, width - 1) ?
          max2(min2(width, cut + STAGES), width - max2(0, cut - STAGES)) : width;
      on_lane1 = lane1.size() != 0 && width - max2(0, cut - STAGES) > min2(width, cut + STAGES);
      // Take the fill as the lag of the wider chain's record behind its input
      cycles = STAGES * (wide + 1 + LATENCY) + LEAD;
      fill = longint'(cycles);
      span = last_out - first_in + 1;

      // Time the middle half of the rows on the lane of the wider chain
      first_row = height / 4;
      last_row = (3 * height) / 4;
      row_cycles = (measure == 1) ? wide : width;
      steady = on_lane1 ? eol1_at[last_row] - eol1_at[first_row] :
          eol0_at[last_row] - eol0_at[first_row];
      cycles = (last_row - first_row) * row_cycles;
      $display(
          "  rows %0d to %0d in %0d cycles, %0.4f pixels a clock, %0d cycles a row expected (%0.4f pixels a clock)",
          first_row, last_row, steady, real'((last_row - first_row) * width) / real'(steady),
          row_cycles, real'(width) / real'(row_cycles));
      if (steady > longint'(cycles) + 2) begin
        extra++;
        $display("  rate below the target, %0d cycles over %0d rows", steady - longint'(cycles),
                 last_row - first_row);
      end

      // Bound the whole pass by the rows and the chain fill. In a split SOLVE
      // pass chain 1 starts at column b1, which the divider reaches b1 / 2
      // transfers after the first, because the rate cases send pairs.
      cycles  = ((measure == 1) ? wide * height : n_pix + wide) + RATE_SLACK;
      allowed = longint'(cycles) + fill;
      if (measure == 1 && split_of(kind, width, 0, width - 1)) begin
        int begin1;
        int width1;
        int end1;
        begin1 = max2(0, cut - STAGES);
        width1 = width - begin1;
        end1 = begin1 / 2 + width1 * height + STAGES * (width1 + 1 + LATENCY) + LEAD + RATE_SLACK;
        if (longint'(end1) > allowed) allowed = longint'(end1);
      end
      $display(
          "  %0d pixels in %0d cycles from the first input to the last record, %0d allowed with a chain fill of %0d, first record after %0d cycles",
          n_pix, span, allowed, fill, first_out - first_in);
      fill_errors = 0;
      if (span > allowed) begin
        fill_errors++;
        $display("  pass longer than its rows and the chain fill by %0d cycles", span - allowed);
      end
      report({name, "_fill"}, fill_errors);
    end
    rec_run = 1'b0;
    acc_watch = 1'b0;
    acc_forbid = 1'b0;
    extra += rec_errors + hold_errors + acc_errors + carried_errors + quiet_errors - quiet_mark;
    carried_errors = 0;
    quiet_mark = quiet_errors;
    report(name, extra);

    // Empty the unit after a failure, so that the next case starts clean
    if (extra != 0) pulse_clear();
  endtask

  function automatic string pairing_name(input int pairing);
    return (pairing == PAIRS) ? "pairs" : (pairing == SINGLES) ? "single pixels" : "mixed";
  endfunction

  // Find the split width where chain 0's pair FIFO must hold the most
  // pixels for the joiner, N_0 of the microarchitecture chapter
  task automatic find_worst_skew(output int skew_width, output int skew_rows);
    int worst;
    worst = -1000000;
    skew_width = 9;
    skew_rows = RTM_MIN_LEVEL_DIM;
    for (int w = 9; w <= PAIR_W; w++) begin
      int cut;
      int b1;
      int e0;
      int w1;
      int rows;
      int delta1;
      int need;
      cut = ceil8((w + 1) / 2);
      b1 = max2(0, cut - STAGES);
      e0 = min2(w, cut + STAGES);
      w1 = w - b1;
      rows = (STAGES * (1 + LATENCY) + LEAD - 1) / w1;
      delta1 = (STAGES * (1 + LATENCY) + LEAD - 1) % w1;
      need = rows * (e0 - w1) + min2(e0, b1 + delta1 + 1) - delta1 - 1 - e0 - 4;
      if (split_of(int'(RTM_PASS_FINAL), w, 0, w - 1) && need > worst) begin
        worst = need;
        skew_width = w;
        skew_rows = STAGES + rows + 12;
      end
    end
    $display("  largest N_0 %0d pixels at width %0d, run over %0d rows", worst, skew_width,
             skew_rows);
  endtask

  // Find the width where chain 1's pair FIFO must hold the most (N_1)
  task automatic find_worst_join1(output int join_width, output int join_rows);
    int worst;
    worst = -1000000;
    join_width = 9;
    join_rows = RTM_MIN_LEVEL_DIM;
    for (int w = 9; w <= PAIR_W; w++) begin
      int cut;
      int b1;
      int e0;
      int w1;
      int lag;
      int rows;
      int column;
      int need;
      cut = ceil8((w + 1) / 2);
      b1 = max2(0, cut - STAGES);
      e0 = min2(w, cut + STAGES);
      w1 = w - b1;
      lag = STAGES * (1 + LATENCY) + LEAD;
      rows = (cut - 1 + lag) / e0;
      column = (cut - 1 + lag) % e0;
      need = rows * w1 + max2(0, column + 1 - b1) - (cut - b1) - 4 - lag;
      if (split_of(int'(RTM_PASS_FINAL), w, 0, w - 1) && need > worst) begin
        worst = need;
        join_width = w;
        join_rows = STAGES + rows + 12;
      end
    end
    $display("  largest N_1 %0d pixels at width %0d, run over %0d rows", worst, join_width,
             join_rows);
  endtask

  // Run one whole-level pass with stalls on every stream
  task automatic run_stalled(input string name, input int kind, input bit du_zero, input bit g_read,
                             input int width, input int height, input int du_mode, input int g_mode,
                             input int unsigned seed, input int pairing, input int in_du,
                             input int in_g, input int out0, input int out1, input int measure);
    if (!case_selected(name)) return;
    $display("case %s: kind %0d, %0dx%0d, %s, valid %0d%%/%0d%%, ready %0d%%/%0d%%", name, kind,
             width, height, pairing_name(pairing), in_du, in_g, out0, out1);
    setup_level(kind, du_zero, width, height, du_mode, g_mode, seed);
    launch_pass(kind, du_zero, g_read, width, height, 1'b0, 12'd0, 0, width - 1, pairing, in_du,
                in_g, out0, out1, seed);
    sum_now = iter_expect_sum();
    finish_pass(name, kind, width, height, measure);
  endtask

  task automatic run_pass(input string name, input int kind, input bit du_zero, input bit g_read,
                          input int width, input int height, input int du_mode, input int g_mode,
                          input int unsigned seed, input int in_p, input int out_p);
    run_stalled(name, kind, du_zero, g_read, width, height, du_mode, g_mode, seed, PAIRS, in_p,
                in_p, out_p, out_p, 0);
  endtask

  // Solve a level wider than the pair as stripes, each divided between the
  // chains, and compare the core columns with the unstriped model
  task automatic run_striped_level(input string name, input bit du_zero, input int width,
                                   input int height, input int du_mode, input int g_mode,
                                   input int unsigned seed, input int pairing, input int in_p,
                                   input int out_p);
    int core;
    int stripes;
    int failed_before;
    longint unsigned level_sum;
    if (!case_selected(name)) return;
    core = PAIR_W - 2 * STAGES;
    stripes = (width + core - 1) / core;
    $display("case %s: %0dx%0d in %0d stripes of %0d core columns, %s, valid %0d%%, ready %0d%%",
             name, width, height, stripes, core, pairing_name(pairing), in_p, out_p);
    setup_level(int'(RTM_PASS_SOLVE), du_zero, width, height, du_mode, g_mode, seed);
    failed_before = failed;
    level_sum = 0;
    for (int stripe = 0; stripe < stripes; stripe++) begin
      int lo;
      int hi;
      int read_lo;
      int read_hi;
      lo = stripe * core;
      hi = min2(lo + core, width);
      read_lo = max2(lo - STAGES, 0);
      read_hi = min2(hi + STAGES, width);
      $display("  stripe %0d: core %0d to %0d, read %0d to %0d", stripe, lo, hi - 1, read_lo,
               read_hi - 1);
      iter_window(read_lo, read_hi - read_lo);
      launch_pass(int'(RTM_PASS_SOLVE), du_zero, 1'b0, read_hi - read_lo, height, 1'b1,
                  12'(read_lo), lo - read_lo, hi - 1 - read_lo, pairing, in_p, in_p, out_p,
                  (out_p > 20) ? out_p - 20 : out_p, seed + 32'(stripe));
      sum_now = iter_column_sum(lo, hi - 1);
      level_sum += sum_now;
      finish_pass($sformatf("%s_stripe%0d", name, stripe), int'(RTM_PASS_SOLVE), read_hi - read_lo,
                  height, 0);
    end
    iter_window(0, width);
    if (level_sum != iter_expect_sum()) begin
      failed++;
      $display("FAIL %s_level_sum (stripe sums add up to %0d, the level's is %0d)", name,
               level_sum, iter_expect_sum());
    end
    if (failed == failed_before)
      $display("  level of %0d stripes matches the unstriped solve", stripes);
  endtask

  // Clear in the middle of a split pass, then check the unit is idle and empty
  task automatic run_clear_case(input string name);
    int case_errors;
    int width;
    if (!case_selected(name)) return;
    width = PAIR_W - 3;
    $display("case %s: split SOLVE of %0dx10 cleared after %0d cycles", name, width,
             100 + 20 * STAGES);
    setup_level(int'(RTM_PASS_SOLVE), 1'b0, width, 10, DU_SMALL, G_TYPICAL, 32'd77);
    launch_pass(int'(RTM_PASS_SOLVE), 1'b0, 1'b0, width, 10, 1'b0, 12'd0, 0, width - 1, MIXED, 80,
                70, 60, 50, 32'd77);
    repeat (100 + 20 * STAGES) @(negedge clk);
    pulse_clear();
    case_errors = 0;
    repeat (4) begin
      @(negedge clk);
      if (m_rec_valid || m_rec1_valid || s_du_ready || s_grad_ready || acc_valid) case_errors++;
    end
    if (case_errors != 0) $display("  unit not idle and empty after clear");
    case_errors += quiet_errors - quiet_mark;
    quiet_mark = quiet_errors;
    report(name, case_errors);
  endtask

  `include "rtm_iter_pair_restart.svh"

  // Clear a split pass while both chains hold records that the slow record
  // lanes have not taken, then check that none of them leaves after the clear
  task automatic run_held_clear_case(input string name, input int kind);
    int case_errors;
    int width;
    int waited;
    if (!case_selected(name)) return;
    width = PAIR_W - 3;
    $display("case %s: kind %0d, %0dx10 split, cleared with records held in both chains", name,
             kind, width);
    setup_level(kind, 1'b0, width, 10, DU_SMALL, G_TYPICAL, 32'd78);
    launch_pass(kind, 1'b0, 1'b0, width, 10, 1'b0, 12'd0, 0, width - 1, MIXED, 100, 100, 5, 5,
                32'd78);
    waited = 0;
    while (rec0_idx == 0 && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    case_errors = (rec0_idx == 0) ? 1 : 0;
    if (rec0_idx == 0) $display("  no record left before the clear");
    repeat (4 * STAGES + 20) @(negedge clk);
    $display("  cleared after %0d records on m_rec and %0d on m_rec1", rec0_idx, rec1_idx);
    pulse_clear();
    repeat (8) begin
      @(negedge clk);
      if (m_rec_valid || m_rec1_valid || s_du_ready || s_grad_ready || acc_valid) case_errors++;
    end
    if (case_errors != 0) $display("  unit not idle and empty after clear");
    report(name, case_errors);
  endtask

  initial begin
    int line;
    int under;
    int odd_limit;
    int wide;
    int core;
    int random_cases;
    passed = 0;
    failed = 0;
    known = 0;
    delta_cases = 0;
    cycle = 0;
    line = PAIR_W;
    core = PAIR_W - 2 * STAGES;
    wide = 3 * PAIR_W + 5;
    odd_limit = PAIR_W - 1;
    // Draw the stall patterns from the run seed too, the pixels from the case seed
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    $display("rtm_iter_pair_tb: CHAINS 2, STAGES %0d, CHAIN_W %0d, pair limit %0d, seed %0d",
             STAGES, CHAIN_W, PAIR_W, run_seed);
    rst_n = 1'b0;
    clear = 1'b0;
    pass_start = 1'b0;
    pcfg = '0;
    n_pix = 0;
    width_now = 4;
    tb_restart = 1'b1;
    du_run = 1'b0;
    g_run = 1'b0;
    rec_run = 1'b0;
    du_pct = 100;
    g_pct = 100;
    rec0_pct = 100;
    rec1_pct = 100;
    bypass_now = 1'b0;
    g_zero_now = 1'b0;
    du_forbid = 1'b0;
    g_forbid = 1'b0;
    acc_forbid = 1'b0;
    acc_watch = 1'b0;
    ready_mode = READY_DRAWN;
    settle_cycles = 8;
    carried_errors = 0;
    quiet_mark = 0;
    quiet_errors = 0;
    acc_rises = 0;
    started_pixels = 0;
    after_clear_reg = 1'b0;
    in_pass_reg = 1'b0;
    acc_high_reg = 1'b0;
    seed_now = 1;
    step_at = new[1];
    lane0 = new[0];
    lane1 = new[0];
    repeat (5) @(negedge clk);
    tb_restart = 1'b0;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Run narrow levels on chain 0 alone and width 9 split. Widths below the
    // smallest level are left out, because the descriptor check refuses them
    // and the unit's bound checker asserts it.
    for (int w = RTM_MIN_LEVEL_DIM; w <= 9; w++) begin
      run_pass($sformatf("width_%0d", w), int'(RTM_PASS_SOLVE), 0, 0, w, 6, DU_SMALL, G_TYPICAL,
               32'(w), 100, 100);
    end
    for (int w = RTM_MIN_LEVEL_DIM; w <= 9; w++) begin
      run_stalled($sformatf("width_%0d_final_single", w), int'(RTM_PASS_FINAL), 0, 0, w, 7, DU_FULL,
                  G_TYPICAL, 32'(20 + w), SINGLES, 100, 100, 100, 100, 0);
    end
    run_pass("final_width_7", int'(RTM_PASS_FINAL), 0, 0, 7, 5, DU_FULL, G_STEEP, 41, 100, 100);
    run_pass("final_width_9", int'(RTM_PASS_FINAL), 0, 0, 9, 5, DU_FULL, G_STEEP, 42, 100, 100);
    run_pass("solve0_width_9", int'(RTM_PASS_SOLVE0), 1, 0, 9, 7, DU_ZERO, G_FLAT, 43, 100, 100);

    // Odd widths, and the pair limit with the widths just under it
    run_pass("odd_11", int'(RTM_PASS_SOLVE), 0, 0, 11, 7, DU_FULL, G_TYPICAL, 51, 100, 100);
    run_pass("odd_13_final", int'(RTM_PASS_FINAL), 0, 0, 13, 6, DU_SMALL, G_FLAT, 52, 100, 100);
    run_pass("odd_limit", int'(RTM_PASS_SOLVE), 0, 0, odd_limit, 6, DU_SMALL, G_EXPONENTS, 53, 100,
             100);
    run_pass("odd_limit_final", int'(RTM_PASS_FINAL), 0, 0, odd_limit, 6, DU_FULL, G_TYPICAL, 54,
             100, 100);
    run_pass("limit", int'(RTM_PASS_SOLVE), 0, 0, line, 6, DU_SMALL, G_TYPICAL, 55, 100, 100);
    run_pass("limit_final", int'(RTM_PASS_FINAL), 0, 0, line, 6, DU_FULL, G_STEEP, 56, 100, 100);
    run_pass("limit_solve0", int'(RTM_PASS_SOLVE0), 1, 0, line, 6, DU_ZERO, G_TYPICAL, 57, 100,
             100);
    for (int i = 2; i <= 8; i += 3) begin
      under = line - i;
      run_pass($sformatf("under_limit_%0d", under), int'(RTM_PASS_SOLVE), 0, 0, under, 5, DU_SMALL,
               G_TYPICAL, 32'(60 + i), 100, 100);
      run_pass($sformatf("under_limit_%0d_final", under), int'(RTM_PASS_FINAL), 0, 0, under, 5,
               DU_SMALL, G_FLAT, 32'(70 + i), 100, 100);
    end

    // Unequal column ranges, with delta zero and not zero on each chain
    run_pass("unequal_17", int'(RTM_PASS_SOLVE), 0, 0, 17, 8, DU_SMALL, G_TYPICAL, 81, 100, 100);
    run_pass("unequal_17_final", int'(RTM_PASS_FINAL), 0, 0, 17, 8, DU_FULL, G_TYPICAL, 82, 100,
             100);
    run_pass("unequal_25", int'(RTM_PASS_SOLVE), 0, 0, 25, 8, DU_SMALL, G_FLAT, 83, 100, 100);
    run_pass("unequal_25_final", int'(RTM_PASS_FINAL), 0, 0, 25, 9, DU_SMALL, G_TYPICAL, 84, 100,
             100);
    run_pass("unequal_29_solve0", int'(RTM_PASS_SOLVE0), 1, 0, 29, 8, DU_ZERO, G_TYPICAL, 85, 100,
             100);
    run_pass("unequal_under_limit_7", int'(RTM_PASS_FINAL), 0, 0, line - 7, 7, DU_FULL, G_STEEP, 86,
             100, 100);

    // Run the joined passes where chain 0's pair FIFO must hold the most,
    // over enough rows for chain 1 to trail by whole rows
    begin
      int skew_width;
      int skew_rows;
      find_worst_skew(skew_width, skew_rows);
      run_stalled("final_worst_skew", int'(RTM_PASS_FINAL), 0, 0, skew_width, skew_rows, DU_SMALL,
                  G_TYPICAL, 87, PAIRS, 100, 100, 100, 100, 0);
      run_stalled("final_worst_skew_stalls", int'(RTM_PASS_FINAL), 0, 0, skew_width, skew_rows,
                  DU_FULL, G_STEEP, 88, PAIRS, 80, 90, 40, 100, 0);
      run_stalled("solve0_worst_skew", int'(RTM_PASS_SOLVE0), 1, 0, skew_width, skew_rows, DU_ZERO,
                  G_TYPICAL, 89, SINGLES, 100, 100, 100, 100, 0);
      run_stalled("solve_worst_skew_stalls", int'(RTM_PASS_SOLVE), 0, 0, skew_width, skew_rows,
                  DU_SMALL, G_FLAT, 90, MIXED, 100, 100, 15, 60, 0);
    end

    // Run the joined passes where chain 1's pair FIFO must hold the most
    begin
      int join_width;
      int join_rows;
      find_worst_join1(join_width, join_rows);
      run_stalled("final_worst_join1", int'(RTM_PASS_FINAL), 0, 0, join_width, join_rows, DU_SMALL,
                  G_TYPICAL, 131, PAIRS, 100, 100, 100, 100, 0);
      run_stalled("solve0_worst_join1", int'(RTM_PASS_SOLVE0), 1, 0, join_width, join_rows, DU_ZERO,
                  G_TYPICAL, 132, SINGLES, 100, 100, 100, 100, 0);
      run_stalled("final_worst_join1_stalls", int'(RTM_PASS_FINAL), 0, 0, join_width, join_rows,
                  DU_FULL, G_STEEP, 133, MIXED, 80, 90, 40, 100, 0);
    end

    // Run a tall joined pass at every width the pair takes, so that each
    // width reaches its own worst wait of the joiner
    for (int w = 9; w <= PAIR_W; w++) begin
      int lag;
      lag = STAGES * (1 + LATENCY) + LEAD;
      if (split_of(int'(RTM_PASS_FINAL), w, 0, w - 1)) begin
        run_stalled($sformatf("final_tall_%0d", w), int'(RTM_PASS_FINAL), 0, 0, w,
                    STAGES + 2 * lag / w + 12, DU_SMALL, G_TYPICAL, 32'(300 + w), PAIRS, 100, 100,
                    100, 100, 0);
      end
    end

    // Stall every stream, each with its own gaps
    run_stalled("stall_inputs", int'(RTM_PASS_SOLVE), 0, 0, line - 3, 7, DU_SMALL, G_FLAT, 91,
                PAIRS, 35, 60, 100, 100, 0);
    run_stalled("stall_outputs", int'(RTM_PASS_SOLVE), 0, 0, line - 3, 7, DU_SMALL, G_FLAT, 92,
                PAIRS, 100, 100, 30, 45, 0);
    run_stalled("stall_rec1_only", int'(RTM_PASS_SOLVE), 0, 0, line, 8, DU_SMALL, G_TYPICAL, 93,
                PAIRS, 100, 100, 100, 10, 0);
    run_stalled("stall_rec0_only", int'(RTM_PASS_SOLVE), 0, 0, line, 8, DU_SMALL, G_TYPICAL, 94,
                PAIRS, 100, 100, 10, 100, 0);
    run_stalled("stall_final", int'(RTM_PASS_FINAL), 0, 0, line - 5, 8, DU_FULL, G_TYPICAL, 95,
                MIXED, 50, 40, 35, 100, 0);
    run_stalled("stall_solve0", int'(RTM_PASS_SOLVE0), 1, 0, 25, 8, DU_ZERO, G_STEEP, 96, SINGLES,
                100, 45, 40, 100, 0);
    // Hold one lane back for many rows, and throttle the joiner
    run_stalled("stall_rec1_long", int'(RTM_PASS_SOLVE), 0, 0, line, 40, DU_SMALL, G_TYPICAL, 97,
                PAIRS, 100, 100, 100, 5, 0);
    run_stalled("stall_rec0_long", int'(RTM_PASS_SOLVE), 0, 0, line - 7, 40, DU_SMALL, G_FLAT, 98,
                PAIRS, 100, 100, 5, 100, 0);
    run_stalled("stall_final_long", int'(RTM_PASS_FINAL), 0, 0, line - 1, 60, DU_FULL, G_TYPICAL,
                99, PAIRS, 70, 60, 50, 100, 0);
    run_stalled("stall_final_bursts", int'(RTM_PASS_FINAL), 0, 0, line, 40, DU_SMALL, G_STEEP, 100,
                PAIRS, 100, 100, 8, 100, 0);
    for (int i = 0; i < 3; i++) begin
      run_stalled($sformatf("stall_seed_%0d", 200 + i), int'(RTM_PASS_SOLVE), 0, 0,
                  9 + int'((i * 7 + 5) % (line - 8)), 6 + i, DU_SMALL, G_EXPONENTS, 32'(200 + i),
                  MIXED, 40 + 20 * i, 80 - 20 * i, 50 + 15 * i, 70 - 25 * i, 0);
    end

    // Cover the pairings and the other pass kinds
    run_stalled("single_pixel_transfers", int'(RTM_PASS_SOLVE), 0, 0, line - 1, 6, DU_SMALL,
                G_TYPICAL, 101, SINGLES, 100, 100, 100, 100, 0);
    run_stalled("mixed_pairs", int'(RTM_PASS_SOLVE), 0, 0, line - 2, 6, DU_FULL, G_RANDOM, 102,
                MIXED, 100, 100, 100, 100, 0);
    run_pass("solve_du_zero_bit", int'(RTM_PASS_SOLVE), 1, 0, line - 4, 6, DU_SMALL, G_TYPICAL, 103,
             100, 100);
    run_pass("prop_wide", int'(RTM_PASS_PROP), 0, 1, wide, 5, DU_FULL, G_TYPICAL, 104, 70, 70);
    run_pass("prop_wide_no_g", int'(RTM_PASS_PROP), 0, 0, wide, 4, DU_SMALL, G_TYPICAL, 105, 100,
             100);
    run_pass("grad_wide", int'(RTM_PASS_GRAD), 0, 0, wide, 4, DU_FULL, G_TYPICAL, 106, 80, 80);

    // Back-to-back passes that change the division
    run_pass("b2b_solve_limit", int'(RTM_PASS_SOLVE), 0, 0, line, 4, DU_SMALL, G_TYPICAL, 111, 100,
             100);
    run_pass("b2b_solve_narrow", int'(RTM_PASS_SOLVE), 0, 0, 8, 4, DU_SMALL, G_TYPICAL, 112, 100,
             100);
    run_pass("b2b_final_odd", int'(RTM_PASS_FINAL), 0, 0, line - 9, 4, DU_SMALL, G_TYPICAL, 113,
             100, 100);
    run_pass("b2b_prop", int'(RTM_PASS_PROP), 0, 1, line, 4, DU_SMALL, G_TYPICAL, 114, 100, 100);
    run_pass("b2b_solve0", int'(RTM_PASS_SOLVE0), 1, 0, line - 6, 4, DU_ZERO, G_TYPICAL, 115, 100,
             100);

    // Clear in mid-pass and carry on
    run_clear_case("clear_mid_split");
    run_held_clear_case("clear_held_final", int'(RTM_PASS_FINAL));
    run_held_clear_case("clear_held_solve", int'(RTM_PASS_SOLVE));
    run_pass("after_clear", int'(RTM_PASS_SOLVE), 0, 0, line - 1, 6, DU_SMALL, G_TYPICAL, 116, 90,
             90);

    // Cut passes by clear and reset, and start the next pass at once
    run_restart_cases();

    // Run passes back to back with back-pressure on both lanes
    for (int i = 0; i < 6; i++) begin
      run_back_to_back($sformatf("pressure_%0d", i), 10, 32'(800 + 20 * i));
    end

    // Striped levels, each stripe divided at its own cut
    run_striped_level("stripe_du_zero", 1'b1, 4 * core + 5, 6, DU_ZERO, G_TYPICAL, 121, PAIRS, 100,
                      100);
    run_striped_level("stripe_du_read", 1'b0, 4 * core + 5, 7, DU_SMALL, G_FLAT, 122, PAIRS, 100,
                      100);
    run_striped_level("stripe_last_narrow", 1'b0, 3 * core + 1, 6, DU_FULL, G_STEEP, 123, MIXED, 60,
                      60);
    run_striped_level("stripe_random_stalls", 1'b0, 2 * core + 11, 7, DU_SMALL, G_EXPONENTS, 124,
                      MIXED, 45, 55);
    run_striped_level("stripe_exact_multiple", 1'b1, 2 * core, 5, DU_ZERO, G_FLAT, 125, PAIRS, 100,
                      70);

    // Draw sizes, kinds, pairings and stalls, then striped levels
    if (!$value$plusargs("RANDOM=%d", random_cases)) random_cases = 6;
    for (int i = 0; i < random_cases; i++) begin
      int width;
      int height;
      int kind;
      int percent[4];
      width = RTM_MIN_LEVEL_DIM + int'($urandom_range(line - RTM_MIN_LEVEL_DIM));
      height = RTM_MIN_LEVEL_DIM + int'($urandom_range(12));
      kind   = (i % 3 == 0) ? int'(RTM_PASS_SOLVE) : (i % 3 == 1) ? int'(RTM_PASS_FINAL) :
          int'(RTM_PASS_SOLVE0);
      foreach (percent[k])
      percent[k] = ($urandom_range(3) == 0) ? 100 : 10 + int'($urandom_range(90));
      run_stalled($sformatf("random_%0d", i), kind, kind == int'(RTM_PASS_SOLVE0), 0, width, height,
                  DU_SMALL + int'($urandom_range(2)), int'($urandom_range(4)), 32'(300 + i),
                  int'($urandom_range(2)), percent[0], percent[1], percent[2], percent[3], 0);
    end
    for (int i = 0; i < random_cases / 6; i++) begin
      run_striped_level($sformatf("random_stripes_%0d", i), 1'(i % 2),
                        line + 1 + int'($urandom_range(3 * line)),
                        RTM_MIN_LEVEL_DIM + int'($urandom_range(6)), DU_SMALL, int'($urandom_range(4
                        )), 32'(400 + i), int'($urandom_range(2)), 30 + int'($urandom_range(70)),
                        30 + int'($urandom_range(70)));
    end

    // Measure the rates with no stalls over long frames
    run_stalled("rate_solve_limit", int'(RTM_PASS_SOLVE), 0, 0, line, 6000 / line + 100, DU_TINY,
                G_TYPICAL, 131, PAIRS, 100, 100, 100, 100, 1);
    run_stalled("rate_solve_unequal", int'(RTM_PASS_SOLVE), 0, 0, line - 7, 6000 / line + 100,
                DU_TINY, G_TYPICAL, 132, PAIRS, 100, 100, 100, 100, 1);
    run_stalled("rate_final", int'(RTM_PASS_FINAL), 0, 0, line, 6000 / line + 100, DU_TINY,
                G_TYPICAL, 133, PAIRS, 100, 100, 100, 100, 2);
    run_stalled("rate_chain0_alone", int'(RTM_PASS_SOLVE), 0, 0, 8, 1000, DU_TINY, G_TYPICAL, 134,
                PAIRS, 100, 100, 100, 100, 1);

    // Require a case with unequal ranges and delta not zero on both chains
    if (case_selected("delta_coverage")) begin
      if (delta_cases == 0) begin
        failed++;
        $display(
            "FAIL delta_coverage (no split pass had unequal ranges and delta not zero on both chains)");
      end else begin
        passed++;
        $display("PASS delta_coverage (%0d split passes)", delta_cases);
      end
    end

    if (quiet_errors != quiet_mark) begin
      failed++;
      $display("FAIL quiet_outputs (%0d errors after the last case)", quiet_errors - quiet_mark);
    end
    failed += unmatched_cases();
    if (known != 0) $display("%0d known failures not counted", known);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rtm_iter_pair_tb: %0d cases failed", failed);
    $finish;
  end

endmodule
