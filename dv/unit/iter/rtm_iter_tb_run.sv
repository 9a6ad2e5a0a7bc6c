// Solver chain test sequence for one chain size

module rtm_iter_tb_run #(
    parameter integer STAGES  = 32,
    parameter integer CHAIN_W = 960,
    parameter bit     STRIPES = 1'b0
) (
    input  wire go,
    output reg  done,
    output int  passed,
    output int  failed
);

  // verilator lint_off UNUSEDPARAM
  // Shared definitions, most of which other units use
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

  // Name the du and gradient choices of the DPI shim
  localparam int DU_ZERO = 0;
  localparam int DU_SMALL = 1;
  localparam int DU_FULL = 2;
  localparam int DU_TINY = 3;
  localparam int G_TYPICAL = 0;
  localparam int G_FLAT = 1;
  localparam int G_STEEP = 2;
  localparam int G_RANDOM = 3;
  localparam int G_EXPONENTS = 4;

  // Cap the cycles far above any sequence
  localparam longint WATCHDOG = 64'd20_000_000;

  reg clk;
  reg rst_n;
  reg clear;
  reg pass_start;
  reg [RTM_PCFG_W-1:0] pcfg;

  reg s_du_valid;
  wire s_du_ready;
  reg [31:0] s_du_data;
  reg s_du_eol;
  reg s_du_eof;
  reg s_grad_valid;
  wire s_grad_ready;
  reg [63:0] s_grad_data;
  reg s_grad_eol;
  reg s_grad_eof;
  wire m_rec_valid;
  reg m_rec_ready;
  wire [95:0] m_rec_data;
  wire m_rec_eol;
  wire m_rec_eof;
  wire [47:0] acc_sum;
  wire acc_valid;

  // Run the clock only while this sequence runs
  initial begin
    clk = 1'b0;
    wait (go);
    while (!done) #1 clk = ~clk;
  end

  // Chain 1's lane of a two-chain build stays idle here
  // verilator lint_off UNUSEDSIGNAL
  wire rec1_valid;
  wire [31:0] rec1_data;
  wire rec1_eol;
  wire rec1_eof;
  // verilator lint_on UNUSEDSIGNAL

  rtm_iter #(
      .CHAINS (1),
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
      .s_du_data   ({32'd0, s_du_data}),
      .s_du_two    (1'b0),
      .s_du_eol    (s_du_eol),
      .s_du_eof    (s_du_eof),
      .s_grad_valid(s_grad_valid),
      .s_grad_ready(s_grad_ready),
      .s_grad_data ({64'd0, s_grad_data}),
      .s_grad_two  (1'b0),
      .s_grad_eol  (s_grad_eol),
      .s_grad_eof  (s_grad_eof),
      .m_rec_valid (m_rec_valid),
      .m_rec_ready (m_rec_ready),
      .m_rec_data  (m_rec_data),
      .m_rec_eol   (m_rec_eol),
      .m_rec_eof   (m_rec_eof),
      .m_rec1_valid(rec1_valid),
      .m_rec1_ready(1'b1),
      .m_rec1_data (rec1_data),
      .m_rec1_eol  (rec1_eol),
      .m_rec1_eof  (rec1_eof),
      .acc_sum     (acc_sum),
      .acc_valid   (acc_valid)
  );

  // Share pass state with the drivers and checkers. The sequence writes it
  // at the falling edge, so no clocked block races with it. Records leave in
  // rows of sw_now, starting at column core_lo_now of each input row.
  int n_pix;
  int n_out;
  int width_now;
  int core_lo_now;
  int sw_now;
  longint unsigned sum_now;
  bit tb_restart;
  bit du_run;
  bit g_run;
  bit rec_run;
  int in_pct;
  int out_pct;
  bit bypass_now;
  bit g_zero_now;
  bit du_forbid;
  bit g_forbid;
  bit taps_on;

  // Count progress, each counter in one clocked block
  longint cycle;
  int du_idx;
  int g_idx;
  int rec_idx;
  int rec_errors;
  int tap_errors;
  longint first_out;
  longint last_out;
  int tap_idx[1:STAGES];
  int forbid_count;

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 64'd0;
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog: %0d cycles without finishing the sequence", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Drive du with random gaps, holding each word until taken
  always @(posedge clk) begin
    int next;
    next = tb_restart ? 0 : du_idx;
    if (s_du_valid && s_du_ready) next = next + 1;
    du_idx <= next;
    if (!du_run) begin
      s_du_valid <= 1'b0;
    end else if (s_du_valid && !s_du_ready) begin
      s_du_valid <= 1'b1;
    end else if (next < n_pix && $urandom_range(99) < in_pct) begin
      s_du_valid <= 1'b1;
      s_du_data  <= iter_du(next);
      s_du_eol   <= (next % width_now) == width_now - 1;
      s_du_eof   <= next == n_pix - 1;
    end else begin
      s_du_valid <= 1'b0;
    end
  end

  // Drive gradient records the same way, with their own gaps
  always @(posedge clk) begin
    int next;
    next = tb_restart ? 0 : g_idx;
    if (s_grad_valid && s_grad_ready) next = next + 1;
    g_idx <= next;
    if (!g_run) begin
      s_grad_valid <= 1'b0;
    end else if (s_grad_valid && !s_grad_ready) begin
      s_grad_valid <= 1'b1;
    end else if (next < n_pix && $urandom_range(99) < in_pct) begin
      s_grad_valid <= 1'b1;
      s_grad_data  <= iter_g(next);
      s_grad_eol   <= (next % width_now) == width_now - 1;
      s_grad_eof   <= next == n_pix - 1;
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

  // Take records with random back-pressure and compare them with the model
  always @(posedge clk) begin
    m_rec_ready <= rec_run && ($urandom_range(99) < out_pct);
    if (tb_restart) begin
      rec_idx    <= 0;
      rec_errors <= 0;
      first_out  <= -1;
      last_out   <= -1;
    end else if (m_rec_valid && m_rec_ready) begin
      int unsigned exp_du;
      longint unsigned exp_g;
      bit exp_eol;
      bit exp_eof;
      int in_idx;
      if (rec_idx >= n_out) begin
        rec_errors <= rec_errors + 1;
        $display("  record %0d beyond the frame of %0d", rec_idx, n_out);
      end else begin
        in_idx  = (rec_idx / sw_now) * width_now + core_lo_now + rec_idx % sw_now;
        exp_du  = bypass_now ? iter_du(in_idx) : iter_expect(STAGES, in_idx);
        exp_g   = g_zero_now ? 64'd0 : iter_g(in_idx);
        exp_eol = (rec_idx % sw_now) == sw_now - 1;
        exp_eof = rec_idx == n_out - 1;
        if (m_rec_data[RTM_REC_FLOW_LSB+:32] !== exp_du || m_rec_data[RTM_REC_G_LSB+:64] !== exp_g ||
            m_rec_eol !== exp_eol || m_rec_eof !== exp_eof) begin
          rec_errors <= rec_errors + 1;
          if (rec_errors < 8) begin
            $display(
                "  pixel (%0d, %0d): du %08h expected %08h, G %016h expected %016h, eol %0b/%0b eof %0b/%0b",
                in_idx % width_now, in_idx / width_now, m_rec_data[31:0], exp_du,
                m_rec_data[95:32], exp_g, m_rec_eol, exp_eol, m_rec_eof, exp_eof);
          end
        end
      end
      if (first_out < 0) first_out <= cycle;
      last_out <= cycle;
      rec_idx  <= rec_idx + 1;
    end
  end

  // Compare every stage's output with that many model iterations
  always @(posedge clk) begin
    int found;
    found = 0;
    if (tb_restart) begin
      tap_errors <= 0;
      for (int k = 1; k <= STAGES; k++) tap_idx[k] <= 0;
    end else if (taps_on && dut.u_chain0.advance_reg) begin
      for (int k = 1; k <= STAGES; k++) begin
        if (dut.u_chain0.chain_valid[k]) begin
          if (tap_idx[k] >= n_pix) begin
            found++;
            $display("  stage %0d emitted pixel %0d beyond the frame", k, tap_idx[k]);
          end else if (dut.u_chain0.chain_data[32*k+:32] !== iter_expect(k, tap_idx[k])) begin
            if (tap_errors + found < 8) begin
              $display("  stage %0d pixel (%0d, %0d): %08h expected %08h after %0d iterations", k,
                       tap_idx[k] % width_now, tap_idx[k] / width_now, dut.u_chain0.chain_data[32*k+:32],
                       iter_expect(k, tap_idx[k]), k);
            end
            found++;
          end
          tap_idx[k] <= tap_idx[k] + 1;
        end
      end
      tap_errors <= tap_errors + found;
    end
  end

  function automatic bit is_iterating(input int kind);
    return kind == int'(RTM_PASS_SOLVE0) || kind == int'(RTM_PASS_SOLVE) ||
        kind == int'(RTM_PASS_FINAL);
  endfunction

  task automatic report(input string name, input int case_errors);
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, case_errors);
    end
  endtask

  // Pulse clear and drop every driver
  task automatic pulse_clear();
    @(negedge clk);
    clear   = 1'b1;
    du_run  = 1'b0;
    g_run   = 1'b0;
    rec_run = 1'b0;
    taps_on = 1'b0;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
  endtask

  function automatic bit reads_du_of(input int kind, input bit du_zero);
    return kind == int'(RTM_PASS_PROP) ||
        (is_iterating(kind) && kind != int'(RTM_PASS_SOLVE0) && !du_zero);
  endfunction

  function automatic bit reads_g_of(input int kind, input bit g_read);
    return is_iterating(kind) || kind == int'(RTM_PASS_GRAD) ||
        (kind == int'(RTM_PASS_PROP) && g_read);
  endfunction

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

  // Configure and start a pass and its drivers
  task automatic start_pass(input int kind, input bit du_zero, input bit g_read, input int width,
                            input int height, input int du_mode, input int g_mode,
                            input int unsigned seed, input int in_p, input int out_p,
                            input bit taps);
    setup_level(kind, du_zero, width, height, du_mode, g_mode, seed);
    launch_pass(kind, du_zero, g_read, width, height, 1'b0, 0, width - 1, in_p, out_p, taps);
    sum_now = iter_expect_sum();
  endtask

  // Start a pass on the case set up last, striped or whole
  task automatic launch_pass(input int kind, input bit du_zero, input bit g_read, input int width,
                             input int height, input bit striped, input int core_lo,
                             input int core_hi, input int in_p, input int out_p, input bit taps);
    bit iterate;
    bit bypass;
    bit reads_du;
    bit reads_g;
    int sw;
    iterate = is_iterating(kind);
    bypass = kind == int'(RTM_PASS_PROP) || kind == int'(RTM_PASS_GRAD);
    reads_du = reads_du_of(kind, du_zero);
    reads_g = reads_g_of(kind, g_read);
    sw = core_hi - core_lo + 1;

    @(negedge clk);
    pcfg = '0;
    pcfg[RTM_PCFG_KIND_LSB+:3] = kind[2:0];
    pcfg[RTM_PCFG_WIDTH_LSB+:RTM_DIM_W] = width[RTM_DIM_W-1:0];
    pcfg[RTM_PCFG_HEIGHT_LSB+:RTM_DIM_W] = height[RTM_DIM_W-1:0];
    pcfg[RTM_PCFG_DU_ZERO_BIT] = du_zero;
    pcfg[RTM_PCFG_G_READ_BIT] = g_read;
    if (striped) begin
      pcfg[RTM_PCFG_STRIPED_BIT] = 1'b1;
      pcfg[RTM_PCFG_SW_LSB+:RTM_DIM_W] = sw[RTM_DIM_W-1:0];
      pcfg[RTM_PCFG_CORE_LO_LSB+:RTM_DIM_W] = core_lo[RTM_DIM_W-1:0];
      pcfg[RTM_PCFG_CORE_HI_LSB+:RTM_DIM_W] = core_hi[RTM_DIM_W-1:0];
    end
    pass_start = 1'b1;
    n_pix = width * height;
    n_out = sw * height;
    width_now = width;
    core_lo_now = core_lo;
    sw_now = sw;
    bypass_now = bypass;
    g_zero_now = !reads_g;
    du_forbid = !reads_du;
    g_forbid = !reads_g;
    in_pct = in_p;
    out_pct = out_p;
    tb_restart = 1'b1;
    taps_on = taps && iterate;
    @(negedge clk);
    pass_start = 1'b0;
    tb_restart = 1'b0;
    du_run = reads_du;
    g_run = reads_g;
    rec_run = 1'b1;
  endtask

  // Wait for the frame to leave and check everything around it
  task automatic finish_pass(input string name, input int kind, input int width, input bit wait_acc,
                             input bit measure);
    longint limit;
    int extra;
    int budget;
    extra  = 0;
    budget = 12 * (n_pix + STAGES * (width + 24)) + 4000;
    limit  = cycle + longint'(budget);
    while (rec_idx < n_out && cycle < limit) @(negedge clk);
    if (rec_idx < n_out) begin
      extra++;
      $display("  timed out with %0d of %0d records after %0d cycles", rec_idx, n_out,
               limit - cycle);
    end
    du_run = 1'b0;
    g_run  = 1'b0;
    if (!du_forbid && du_idx != n_pix) begin
      extra++;
      $display("  %0d du words taken, expected %0d", du_idx, n_pix);
    end
    if (!g_forbid && g_idx != n_pix) begin
      extra++;
      $display("  %0d gradient records taken, expected %0d", g_idx, n_pix);
    end
    if (forbid_count != 0) begin
      extra++;
      $display("  ready raised %0d times on a stream the pass does not read", forbid_count);
    end
    if (taps_on) begin
      for (int k = 1; k <= STAGES; k++) begin
        if (tap_idx[k] != n_pix) begin
          extra++;
          $display("  stage %0d emitted %0d pixels, expected %0d", k, tap_idx[k], n_pix);
        end
      end
    end
    if (is_iterating(kind) && wait_acc) begin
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
    if (kind == int'(RTM_PASS_PROP) || kind == int'(RTM_PASS_GRAD)) begin
      repeat (8) begin
        @(negedge clk);
        if (acc_valid) begin
          extra++;
          $display("  acc_valid high after a bypass pass");
        end
      end
    end
    if (rec_idx == n_out) begin
      repeat (4) @(negedge clk);
      if (rec_idx != n_out) begin
        extra++;
        $display("  %0d records after the frame of %0d", rec_idx - n_out, n_out);
      end
    end
    if (measure) begin
      real rate;
      rate = real'(n_pix) / real'(last_out - first_out + 1);
      $display("  %0d pixels in %0d cycles after the fill, %0.4f pixels a clock", n_pix,
               last_out - first_out + 1, rate);
      if (rate < 0.95) begin
        extra++;
        $display("  rate below 0.95 pixels a clock");
      end
    end
    rec_run = 1'b0;
    taps_on = 1'b0;
    report(name, rec_errors + tap_errors + extra);
    if (rec_idx < n_out) pulse_clear();
  endtask

  task automatic run_pass(input string name, input int kind, input bit du_zero, input bit g_read,
                          input int width, input int height, input int du_mode, input int g_mode,
                          input int unsigned seed, input int in_p, input int out_p, input bit taps,
                          input bit wait_acc, input bit measure);
    if (!case_selected(name)) return;
    $display("case %s: kind %0d, %0dx%0d, valid %0d%%, ready %0d%%", name, kind, width, height,
             in_p, out_p);
    start_pass(kind, du_zero, g_read, width, height, du_mode, g_mode, seed, in_p, out_p, taps);
    finish_pass(name, kind, width, wait_acc, measure);
  endtask

  // Solve a level wider than the chain as stripes, each a pass of its own,
  // and compare the core columns with the model's unstriped solve
  task automatic run_striped_level(input string name, input bit du_zero, input int width,
                                   input int height, input int du_mode, input int g_mode,
                                   input int unsigned seed, input int in_p, input int out_p);
    int core;
    int stripes;
    int errors_before;
    longint unsigned level_sum;
    if (!case_selected(name)) return;
    core = CHAIN_W - 2 * STAGES;
    stripes = (width + core - 1) / core;
    $display("case %s: %0dx%0d in %0d stripes of %0d core columns, valid %0d%%, ready %0d%%", name,
             width, height, stripes, core, in_p, out_p);
    setup_level(int'(RTM_PASS_SOLVE), du_zero, width, height, du_mode, g_mode, seed);
    errors_before = failed;
    level_sum = 0;
    for (int stripe = 0; stripe < stripes; stripe++) begin
      int lo;
      int hi;
      int read_lo;
      int read_hi;
      lo = stripe * core;
      hi = (lo + core < width) ? lo + core : width;
      read_lo = (lo - STAGES > 0) ? lo - STAGES : 0;
      read_hi = (hi + STAGES < width) ? hi + STAGES : width;
      iter_window(read_lo, read_hi - read_lo);
      launch_pass(int'(RTM_PASS_SOLVE), du_zero, 1'b0, read_hi - read_lo, height, 1'b1,
                  lo - read_lo, hi - 1 - read_lo, in_p, out_p, 1'b0);
      sum_now = iter_column_sum(lo, hi - 1);
      level_sum += sum_now;
      $display("  stripe %0d: core %0d to %0d, read %0d to %0d", stripe, lo, hi - 1, read_lo,
               read_hi - 1);
      finish_pass($sformatf("%s_stripe%0d", name, stripe), int'(RTM_PASS_SOLVE), read_hi - read_lo,
                  1'b1, 1'b0);
    end
    iter_window(0, width);
    if (level_sum != iter_expect_sum()) begin
      failed++;
      $display("FAIL %s_level_sum (stripe sums add up to %0d, the level's is %0d)", name,
               level_sum, iter_expect_sum());
    end
    if (failed == errors_before)
      $display("  level of %0d stripes matches the unstriped solve", stripes);
  endtask

  // Clear in the middle of a pass, then check the unit is idle and empty
  task automatic run_clear_case(input string name);
    int case_errors;
    if (!case_selected(name)) return;
    $display("case %s", name);
    start_pass(int'(RTM_PASS_SOLVE), 1'b0, 1'b0, (CHAIN_W < 30) ? CHAIN_W : 30, 10, DU_SMALL,
               G_TYPICAL, 32'd77, 80, 80, 1'b0);
    repeat (150 + 30 * STAGES) @(negedge clk);
    pulse_clear();
    case_errors = 0;
    repeat (4) begin
      @(negedge clk);
      if (m_rec_valid || s_du_ready || s_grad_ready || acc_valid) begin
        case_errors++;
      end
    end
    if (case_errors != 0) $display("  unit not idle and empty after clear");
    report(name, case_errors);
  endtask

  // Check that an idle pass kind leaves every port quiet
  task automatic run_idle_case(input string name, input int kind);
    int case_errors;
    if (!case_selected(name)) return;
    $display("case %s: kind %0d", name, kind);
    case_errors = 0;
    @(negedge clk);
    pcfg = '0;
    pcfg[RTM_PCFG_KIND_LSB+:3] = kind[2:0];
    pcfg[RTM_PCFG_WIDTH_LSB+:RTM_DIM_W] = 12'd8;
    pcfg[RTM_PCFG_HEIGHT_LSB+:RTM_DIM_W] = 12'd8;
    pass_start = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
    repeat (200) begin
      @(negedge clk);
      if (m_rec_valid || s_du_ready || s_grad_ready || acc_valid) case_errors++;
    end
    if (case_errors != 0) $display("  port active in an idle pass");
    report(name, case_errors);
  endtask

  // Run the stripe and wide bypass cases of the short chain
  task automatic run_stripe_cases();
    int core;
    int wide;
    core = CHAIN_W - 2 * STAGES;
    wide = 4 * core + 5;

    // Start a level from du = 0, then solve one from memory
    run_striped_level("stripe_du_zero", 1'b1, wide, 7, DU_ZERO, G_TYPICAL, 31, 100, 100);
    run_striped_level("stripe_du_read", 1'b0, wide, 9, DU_SMALL, G_FLAT, 32, 100, 100);

    // Leave a last stripe of one core column, and stall both sides
    run_striped_level("stripe_last_narrow", 1'b0, 3 * core + 1, 6, DU_FULL, G_STEEP, 33, 60, 60);
    run_striped_level("stripe_random_stalls", 1'b0, 2 * core + 11, 8, DU_SMALL, G_EXPONENTS, 34, 45,
                      55);
    run_striped_level("stripe_exact_multiple", 1'b1, 2 * core, 5, DU_ZERO, G_FLAT, 35, 100, 70);

    // Pass a level wider than the chain through the bypass
    run_pass("grad_wide", int'(RTM_PASS_GRAD), 0, 0, wide, 6, DU_FULL, G_TYPICAL, 36, 70, 70, 0, 0,
             0);
    run_pass("prop_wide", int'(RTM_PASS_PROP), 0, 1, wide, 6, DU_FULL, G_TYPICAL, 37, 70, 70, 0, 0,
             0);
    run_pass("prop_wide_no_g", int'(RTM_PASS_PROP), 0, 0, wide, 5, DU_SMALL, G_TYPICAL, 38, 100,
             100, 0, 0, 0);

    // Solve unstriped right after a wide bypass
    run_pass("solve_after_wide", int'(RTM_PASS_SOLVE), 0, 0, CHAIN_W, 6, DU_SMALL, G_TYPICAL, 39,
             100, 100, 1, 1, 0);
    run_pass("grad_full_line", int'(RTM_PASS_GRAD), 0, 0, CHAIN_W, 4, DU_SMALL, G_RANDOM, 40, 100,
             100, 0, 0, 0);
  endtask

  initial begin
    int line;
    int narrow;
    int long_rows;
    int carry_rows;
    done   = 1'b0;
    passed = 0;
    failed = 0;
    wait (go);
    line = CHAIN_W;
    narrow = (CHAIN_W < 16) ? CHAIN_W : 16;
    long_rows = (10000 + CHAIN_W - 1) / CHAIN_W;
    carry_rows = (76800 + CHAIN_W - 1) / CHAIN_W;
    $display("rtm_iter_tb: STAGES %0d, CHAIN_W %0d", STAGES, CHAIN_W);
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
    in_pct = 100;
    out_pct = 100;
    bypass_now = 1'b0;
    g_zero_now = 1'b0;
    du_forbid = 1'b0;
    g_forbid = 1'b0;
    taps_on = 1'b0;
    repeat (5) @(negedge clk);
    tb_restart = 1'b0;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (STRIPES) begin
      run_stripe_cases();
    end else begin
      run_chain_cases(line, narrow, long_rows, carry_rows);
    end

    $display("STAGES %0d, CHAIN_W %0d: %0d cases passed, %0d failed", STAGES, CHAIN_W, passed,
             failed);
    done = 1'b1;
  end

  // Run the cases of a chain at its full size
  task automatic run_chain_cases(input int line, input int narrow, input int long_rows,
                                 input int carry_rows);
    // Check sizes with every stage tapped
    run_pass("min_4x4", int'(RTM_PASS_SOLVE), 0, 0, 4, 4, DU_SMALL, G_TYPICAL, 1, 100, 100, 1, 1,
             0);
    run_pass("full_line", int'(RTM_PASS_SOLVE), 0, 0, line, 4, DU_SMALL, G_FLAT, 2, 100, 100, 1, 1,
             0);
    run_pass("odd_height", int'(RTM_PASS_SOLVE), 0, 0, narrow, 135, DU_SMALL, G_TYPICAL, 3, 70, 70,
             1, 1, 0);
    run_pass("width_5", int'(RTM_PASS_SOLVE), 0, 0, 5, 9, DU_FULL, G_TYPICAL, 4, 100, 100, 1, 1, 0);

    // Stall each side
    run_pass("input_stalls", int'(RTM_PASS_SOLVE), 0, 0, narrow + 7, 9, DU_SMALL, G_FLAT, 5, 30,
             100, 1, 1, 0);
    run_pass("output_stalls", int'(RTM_PASS_SOLVE), 0, 0, narrow + 7, 9, DU_SMALL, G_FLAT, 6, 100,
             25, 1, 1, 0);

    // Cover every pass kind
    run_pass("solve0_zero_du", int'(RTM_PASS_SOLVE0), 1, 0, 13, 7, DU_ZERO, G_FLAT, 7, 70, 70, 1, 1,
             0);
    run_pass("solve_du_zero_bit", int'(RTM_PASS_SOLVE), 1, 0, 9, 6, DU_SMALL, G_TYPICAL, 8, 100,
             100, 0, 1, 0);
    run_pass("final_saturate", int'(RTM_PASS_FINAL), 0, 0, 24, 9, DU_FULL, G_STEEP, 9, 80, 80, 1, 1,
             0);
    run_pass("exponent_sweep", int'(RTM_PASS_SOLVE), 0, 0, (CHAIN_W < 24) ? CHAIN_W : 24, 32,
             DU_TINY, G_EXPONENTS, 20, 100, 100, 1, 1, 0);
    run_pass("random_records", int'(RTM_PASS_SOLVE), 0, 0, 11, 5, DU_FULL, G_RANDOM, 10, 100, 100,
             1, 1, 0);
    run_pass("prop_g_read", int'(RTM_PASS_PROP), 0, 1, 20, 6, DU_FULL, G_TYPICAL, 11, 60, 60, 0, 0,
             0);
    run_pass("prop_no_g", int'(RTM_PASS_PROP), 0, 0, 20, 6, DU_FULL, G_TYPICAL, 12, 60, 60, 0, 0,
             0);
    run_idle_case("zero_idle", int'(RTM_PASS_ZERO));
    run_idle_case("pyr_idle", int'(RTM_PASS_PYR));

    // Back-to-back passes, each pass_start right after the previous eof
    run_pass("b2b_final", int'(RTM_PASS_FINAL), 0, 0, 6, 5, DU_SMALL, G_TYPICAL, 13, 100, 100, 0, 0,
             0);
    run_pass("b2b_prop", int'(RTM_PASS_PROP), 0, 1, 8, 4, DU_SMALL, G_TYPICAL, 14, 100, 100, 0, 0,
             0);
    run_pass("b2b_solve0", int'(RTM_PASS_SOLVE0), 0, 0, 12, 6, DU_ZERO, G_TYPICAL, 15, 100, 100, 1,
             1, 0);
    run_pass("b2b_final_wide", int'(RTM_PASS_FINAL), 0, 0, line, 5, DU_SMALL, G_FLAT, 16, 100, 100,
             0, 0, 0);
    run_pass("b2b_solve_narrow", int'(RTM_PASS_SOLVE), 0, 0, 4, 6, DU_SMALL, G_TYPICAL, 17, 100,
             100, 1, 1, 0);

    // Clear in mid-pass and carry on
    run_clear_case("clear_mid_pass");
    run_pass("after_clear", int'(RTM_PASS_SOLVE), 0, 0, 17, 8, DU_SMALL, G_TYPICAL, 18, 90, 90, 1,
             1, 0);

    // Draw sizes and modes
    for (int i = 0; i < 4; i++) begin
      int width;
      int height;
      int kind;
      width  = 4 + int'($urandom_range(((CHAIN_W < 48) ? CHAIN_W : 48) - 4));
      height = 4 + int'($urandom_range(12));
      kind   = (i % 2 == 0) ? int'(RTM_PASS_SOLVE) : int'(RTM_PASS_FINAL);
      run_pass($sformatf("random_%0d", i), kind, 0, 0, width, height, DU_SMALL + (i % 2),
               (i == 3) ? G_EXPONENTS : i, 32'(100 + i), 50 + 10 * i, 90 - 10 * i, 1, 1, 0);
    end

    // Push the change sum past 32 bits
    run_pass("large_change_sum", int'(RTM_PASS_SOLVE), 0, 0, line, carry_rows, DU_FULL, G_STEEP, 21,
             100, 100, 0, 1, 0);
    if (case_selected("large_change_sum") && iter_expect_sum() < 64'h1_0000_0000) begin
      failed++;
      $display("FAIL large_change_sum_coverage (sum %0d stays below 2^32)", iter_expect_sum());
    end

    // Measure the rate over a long frame
    run_pass("rate", int'(RTM_PASS_SOLVE), 0, 0, line, long_rows, DU_SMALL, G_TYPICAL, 19, 100, 100,
             0, 1, 1);
  endtask

endmodule
