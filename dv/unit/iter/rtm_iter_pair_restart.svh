// Clear, reset and back-to-back cases of the two-chain testbench

  // Points where a pass is cut
  localparam int CUT_AT = 0;
  localparam int CUT_HELD = 1;
  localparam int CUT_LAST = 2;
  localparam int CUT_DONE = 3;

  // Drawn ranges of the cut edge
  localparam int AT_WHOLE = -1;
  localparam int AT_ROWS = 0;

  typedef struct {
    int kind;
    bit du_zero;
    bit g_read;
    int width;
    int height;
    int du_mode;
    int g_mode;
    int pairing;
    int in_du;
    int in_g;
    int out0;
    int out1;
    int ready;
    int unsigned seed;
  } drawn_pass_t;

  int unsigned pick_state;

  // Draw from lo to hi, from the case's own sequence
  function automatic int pick(input int lo, input int hi);
    pick_state = xorshift(pick_state);
    return lo + int'(pick_state % 32'(hi - lo + 1));
  endfunction

  function automatic void seed_picks(input int unsigned seed);
    pick_state = (seed * 32'h9e37_79b1) ^ (run_seed * 32'h85eb_ca6b) | 32'd1;
  endfunction

  function automatic string kind_name(input int kind);
    case (kind)
      int'(RTM_PASS_SOLVE0): return "solve0";
      int'(RTM_PASS_SOLVE): return "solve";
      int'(RTM_PASS_FINAL): return "final";
      int'(RTM_PASS_PROP): return "prop";
      int'(RTM_PASS_GRAD): return "grad";
      default: return "other";
    endcase
  endfunction

  function automatic string ready_name(input int mode);
    return (mode == READY_RUNS) ? "runs" : (mode == READY_TOGGLE) ? "toggled" : "drawn";
  endfunction

  // Draw a kind, split and fused passes most often
  function automatic int pick_kind();
    case (pick(0, 8))
      0, 1, 2: return int'(RTM_PASS_SOLVE);
      3, 4, 5: return int'(RTM_PASS_FINAL);
      6: return int'(RTM_PASS_SOLVE0);
      7: return int'(RTM_PASS_PROP);
      default: return int'(RTM_PASS_GRAD);
    endcase
  endfunction

  // Draw the size, data and stalls of a pass of the given kind
  function automatic drawn_pass_t draw_pass(input int kind, input int unsigned seed);
    drawn_pass_t pass;
    pass.kind = kind;
    pass.du_zero = kind == int'(RTM_PASS_SOLVE0);
    pass.g_read = kind == int'(RTM_PASS_PROP) && pick(0, 1) == 1;
    if (!is_iterating(kind)) pass.width = pick(RTM_MIN_LEVEL_DIM, 2 * PAIR_W);
    else if (pick(0, 3) == 0) pass.width = pick(RTM_MIN_LEVEL_DIM, PAIR_W);
    else pass.width = pick(9, PAIR_W);
    pass.height = pick(RTM_MIN_LEVEL_DIM, 9);
    pass.du_mode = pick(DU_SMALL, DU_FULL);
    pass.g_mode = pick(G_TYPICAL, G_EXPONENTS);
    pass.pairing = pick(PAIRS, MIXED);
    pass.in_du = pick(40, 100);
    pass.in_g = pick(40, 100);
    pass.out0 = pick(15, 100);
    pass.out1 = pick(15, 100);
    pass.ready = pick(READY_DRAWN, READY_TOGGLE);
    pass.seed = seed;
    return pass;
  endfunction

  function automatic string describe_pass(input drawn_pass_t pass);
    return $sformatf("%s %0dx%0d, %s, valid %0d%%/%0d%%, ready %0d%%/%0d%% %s",
                     kind_name(pass.kind),
                     pass.width, pass.height, pairing_name(pass.pairing), pass.in_du, pass.in_g,
                     pass.out0, pass.out1, ready_name(pass.ready));
  endfunction

  // Clocks from pass_start to about the first record without stalls
  function automatic int pass_lag(input drawn_pass_t pass);
    return is_iterating(pass.kind) ? STAGES * (pass.width + 1 + LATENCY) + LEAD : 8;
  endfunction

  // Clocks from pass_start to about the last record without stalls
  function automatic int pass_span(input drawn_pass_t pass);
    return pass_lag(pass) + 2 * pass.width * pass.height;
  endfunction

  // Model the pass and raise pass_start at this falling edge
  task automatic start_drawn(input drawn_pass_t pass);
    ready_mode = pass.ready;
    setup_level(pass.kind, pass.du_zero, pass.width, pass.height, pass.du_mode, pass.g_mode,
                pass.seed);
    sum_now = iter_expect_sum();
    launch_start(pass.kind, pass.du_zero, pass.g_read, pass.width, pass.height, 1'b0, 12'd0, 0,
                 pass.width - 1, pass.pairing, pass.in_du, pass.in_g, pass.out0, pass.out1,
                 pass.seed);
  endtask

  // Run a pass into a clear (reset_cycles 0) or a reset, then start the
  // second pass gap edges after the last edge that sampled the cut
  task automatic run_cut(input string name, input drawn_pass_t first, input int cut_mode,
                         input int at, input int reset_cycles, input int gap,
                         input drawn_pass_t second);
    bit reached;
    int total;
    longint limit;
    string cut_name;
    if (!case_selected(name)) return;
    case (cut_mode)
      CUT_AT: cut_name = $sformatf("at edge %0d after pass_start", at);
      CUT_HELD: cut_name = $sformatf("on a waiting record from edge %0d after pass_start", at);
      CUT_LAST: cut_name = "with the last record of each lane to come";
      default: cut_name = "once every record is taken";
    endcase
    $display("case %s: %s, cut by %s %s, then %s at edge %0d after the cut", name,
             describe_pass(first),
             (reset_cycles == 0) ? "clear" : $sformatf("a reset of %0d clocks", reset_cycles),
             cut_name, describe_pass(second), gap);

    // Start the first pass, streams off if the cut comes at the next edge
    @(negedge clk);
    start_drawn(first);
    if (cut_mode == CUT_AT && at == 1) begin
      @(negedge clk);
      pass_start = 1'b0;
      tb_restart = 1'b0;
      rec_run = 1'b1;
    end else begin
      launch_follow(first.kind);
      repeat (max2(at - 2, 0)) @(negedge clk);
    end

    // Wait for the cut point
    reached = 1'b1;
    total = lane0.size() + lane1.size();
    limit = cycle + 12 * longint'(pass_span(first)) + 4000;
    if (cut_mode == CUT_HELD) begin
      while (!((m_rec_valid && !m_rec_ready) || (m_rec1_valid && !m_rec1_ready)) &&
             rec0_idx + rec1_idx < total && cycle < limit)
        @(negedge clk);
      reached = (m_rec_valid && !m_rec_ready) || (m_rec1_valid && !m_rec1_ready);
    end else if (cut_mode == CUT_LAST) begin
      while (!(rec0_idx >= lane0.size() - 1 && rec1_idx >= lane1.size() - 1) && cycle < limit)
        @(negedge clk);
      reached = rec0_idx >= lane0.size() - 1 && rec1_idx >= lane1.size() - 1 &&
          rec0_idx + rec1_idx < total;
    end else if (cut_mode == CUT_DONE) begin
      while (rec0_idx + rec1_idx < total && cycle < limit) @(negedge clk);
      reached = rec0_idx + rec1_idx == total;
    end
    if (!reached) $display("  the first pass never reached its cut point");
    $display("  cut at cycle %0d with %0d of %0d records taken, acc_valid %0b", cycle,
             rec0_idx + rec1_idx, total, acc_valid);

    // Clear or reset, keeping the drawn ready on both lanes
    du_run = 1'b0;
    g_run = 1'b0;
    acc_watch = 1'b0;
    acc_forbid = 1'b0;
    if (reset_cycles == 0) clear = 1'b1;
    else rst_n = 1'b0;
    repeat (max2(reset_cycles, 1)) @(negedge clk);
    clear = 1'b0;
    rst_n = 1'b1;
    carried_errors += rec_errors + hold_errors + acc_errors + forbid_count + int'(!reached);

    // Start the second pass and check it whole
    repeat (gap - 1) @(negedge clk);
    start_drawn(second);
    launch_follow(second.kind);
    finish_pass(name, second.kind, second.width, second.height, 0);
    ready_mode = READY_DRAWN;
  endtask

  // Run drawn passes, each started in the first clock the unit allows:
  // after the last record of a bypass pass, after acc_valid otherwise
  task automatic run_back_to_back(input string name, input int passes, input int unsigned seed);
    if (!case_selected(name)) return;
    seed_picks(seed);
    $display("case %s: %0d passes back to back", name, passes);
    @(negedge clk);
    for (int i = 0; i < passes; i++) begin
      drawn_pass_t pass;
      pass = draw_pass(pick_kind(), seed + 32'(i));
      $display("  pass %0d: %s", i, describe_pass(pass));
      start_drawn(pass);
      launch_follow(pass.kind);
      settle_cycles = is_iterating(pass.kind) ? 1 : 0;
      finish_pass($sformatf("%s_%0d", name, i), pass.kind, pass.width, pass.height, 0);
    end
    settle_cycles = 8;
    ready_mode = READY_DRAWN;
  endtask

  // Draw the cut and the second pass of a case. The cut falls up to edge
  // at_max after pass_start, or anywhere in the pass, or in its rows.
  task automatic run_cut_drawn(input string name, input int kind, input int cut_mode,
                               input int at_max, input int reset_cycles, input int unsigned seed);
    drawn_pass_t first;
    drawn_pass_t second;
    int at;
    int gap;
    int pixels;
    if (!case_selected(name)) return;
    seed_picks(seed);
    first = draw_pass(kind, seed);
    pixels = first.width * first.height;
    if (cut_mode == CUT_HELD) begin
      first.out0 = pick(10, 40);
      first.out1 = pick(10, 40);
      first.ready = pick(READY_DRAWN, READY_RUNS);
    end
    if (cut_mode == CUT_LAST || cut_mode == CUT_DONE) at = 2;
    else if (at_max == AT_WHOLE) at = pick(1, pass_span(first));
    else if (cut_mode == CUT_HELD) at = pick(pass_lag(first), pass_lag(first) + pixels);
    else if (at_max == AT_ROWS) at = pick(pass_lag(first), pass_span(first) + pixels);
    else at = pick(1, at_max);
    case (pick(0, 4))
      0, 1: gap = 1;
      2: gap = 2;
      3: gap = 3;
      default: gap = pick(4, 8);
    endcase
    second = draw_pass(pick_kind(), seed + 32'd1);
    run_cut(name, first, cut_mode, at, reset_cycles, gap, second);
  endtask

  task automatic run_restart_cases();
    int kinds[5];
    kinds = '{int'(RTM_PASS_SOLVE), int'(RTM_PASS_FINAL), int'(RTM_PASS_SOLVE0),
              int'(RTM_PASS_PROP), int'(RTM_PASS_GRAD)};

    // Clear in the clocks before and after the chains start, next pass at once
    for (int at = 1; at <= 6; at++) begin
      drawn_pass_t first;
      drawn_pass_t second;
      seed_picks(32'(600 + at));
      first = draw_pass((at % 2 == 1) ? int'(RTM_PASS_SOLVE) : int'(RTM_PASS_FINAL), 32'(600 + at));
      first.width = pick(9, PAIR_W);
      second = draw_pass((at % 2 == 1) ? int'(RTM_PASS_FINAL) : int'(RTM_PASS_SOLVE),
                         32'(610 + at));
      second.width = pick(9, PAIR_W);
      run_cut($sformatf("clear_start_%0d", at), first, CUT_AT, at, 0, 1 + (at % 2), second);
    end

    // Clear at a drawn clock of every kind of pass, in the fill and in the rows
    foreach (kinds[k]) begin
      for (int i = 0; i < 6; i++) begin
        run_cut_drawn($sformatf("clear_%s_%0d", kind_name(kinds[k]), i), kinds[k], CUT_AT,
                      (i < 2) ? AT_WHOLE : AT_ROWS, 0, 32'(620 + 10 * k + i));
      end
    end

    // Clear on a waiting record, with one record left and after the last one
    foreach (kinds[k]) begin
      for (int i = 0; i < 2; i++) begin
        run_cut_drawn($sformatf("clear_held_%s_%0d", kind_name(kinds[k]), i), kinds[k], CUT_HELD,
                      AT_ROWS, 0, 32'(700 + 10 * k + i));
        run_cut_drawn($sformatf("clear_last_%s_%0d", kind_name(kinds[k]), i), kinds[k], CUT_LAST,
                      AT_ROWS, 0, 32'(702 + 10 * k + i));
        if (is_iterating(kinds[k]))
          run_cut_drawn($sformatf("clear_done_%s_%0d", kind_name(kinds[k]), i), kinds[k],
                        CUT_DONE, AT_ROWS, 0, 32'(704 + 10 * k + i));
      end
    end

    // Reset for one clock and for several, mid-pass and on a waiting record
    foreach (kinds[k]) begin
      for (int i = 0; i < 2; i++) begin
        run_cut_drawn($sformatf("reset_one_%s_%0d", kind_name(kinds[k]), i), kinds[k], CUT_AT,
                      AT_ROWS, 1, 32'(680 + 10 * k + i));
        run_cut_drawn($sformatf("reset_long_%s_%0d", kind_name(kinds[k]), i), kinds[k], CUT_AT,
                      AT_ROWS, 2 + 3 * i + k, 32'(685 + 10 * k + i));
      end
    end
    run_cut_drawn("reset_start_solve", int'(RTM_PASS_SOLVE), CUT_AT, 5, 1, 32'd766);
    run_cut_drawn("reset_start_final", int'(RTM_PASS_FINAL), CUT_AT, 5, 3, 32'd767);
    run_cut_drawn("reset_held_final", int'(RTM_PASS_FINAL), CUT_HELD, AT_ROWS, 1, 32'd768);
    run_cut_drawn("reset_held_solve", int'(RTM_PASS_SOLVE), CUT_HELD, AT_ROWS, 4, 32'd769);
  endtask
