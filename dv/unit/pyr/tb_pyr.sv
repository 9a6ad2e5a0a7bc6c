// Pyramid testbench

module tb_pyr #(
    parameter int LINE_W = 960
);

  import "DPI-C" function void pyr_model_size(
    int width,
    int height
  );
  import "DPI-C" function void pyr_model_put(
    int index,
    int value
  );
  import "DPI-C" function void pyr_model_run(
    int width,
    int height,
    int nlevels,
    int k0,
    int k1,
    int k2
  );
  import "DPI-C" function int pyr_model_get(
    int level,
    int index
  );

  localparam int BEAT_W = 256;
  localparam int PCFG_W = 205;
  localparam int LEVELS = 4;
  localparam int BEAT_PIX = 16;

  localparam bit [2:0] KIND_PYR = 3'd0;
  localparam bit [2:0] KIND_SOLVE0 = 3'd1;

  typedef bit [BEAT_W+1:0] beat_t;  // eof, eol, data

  bit                         clk;
  logic                       rst_n;
  logic                       clear;
  logic                       pass_start;
  logic   [       PCFG_W-1:0] pcfg;
  logic                       in_valid;
  logic                       in_ready;
  logic   [       BEAT_W-1:0] in_data;
  logic                       in_eol;
  logic                       in_eof;
  logic   [       LEVELS-1:0] lvl_valid;
  logic   [       LEVELS-1:0] lvl_ready;
  logic   [LEVELS*BEAT_W-1:0] lvl_data;
  logic   [       LEVELS-1:0] lvl_eol;
  logic   [       LEVELS-1:0] lvl_eof;

  beat_t                      in_q       [     $];
  beat_t                      exp_q      [LEVELS] [$];
  int                         stall_pct;
  int                         gap_pct;
  bit                         checking;
  int                         tb_errors;
  int                         mon_errors [LEVELS];
  int                         passed;
  int                         failed;
  longint                     cycle;
  longint                     first_take;
  longint                     last_take;

  always #1 clk = ~clk;

  rtm_pyr #(
      .LINE_W(LINE_W)
  ) u_pyr (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .pass_start (pass_start),
      .pcfg       (pcfg),
      .s_in_valid (in_valid),
      .s_in_ready (in_ready),
      .s_in_data  (in_data),
      .s_in_eol   (in_eol),
      .s_in_eof   (in_eof),
      .m_lvl_valid(lvl_valid),
      .m_lvl_ready(lvl_ready),
      .m_lvl_data (lvl_data),
      .m_lvl_eol  (lvl_eol),
      .m_lvl_eof  (lvl_eof)
  );

  // Count cycles and time the input. Inputs change on the falling edge and
  // handshakes are sampled shortly after it, once the logic has settled.
  always @(negedge clk) begin
    #0.2;
    cycle <= rst_n ? cycle + 1 : 0;
    if (in_valid && in_ready) begin
      if (first_take < 0) first_take <= cycle;
      last_take <= cycle;
    end
  end

  // Sum of the errors seen so far
  function automatic int errors();
    int total;
    total = tb_errors;
    for (int level = 0; level < LEVELS; level++) total += mon_errors[level];
    return total;
  endfunction

  // Check every beat of every level against the model
  for (genvar level = 0; level < LEVELS; level++) begin : g_mon
    always @(negedge clk) begin
      lvl_ready[level] <= ($urandom_range(99) >= stall_pct);
      #0.2;
      if (!rst_n) begin
        mon_errors[level] <= 0;
      end else if (lvl_valid[level] && lvl_ready[level] && checking) begin
        beat_t got;
        got = {lvl_eof[level], lvl_eol[level], lvl_data[level*BEAT_W+:BEAT_W]};
        if (exp_q[level].size() == 0) begin
          mon_errors[level] <= mon_errors[level] + 1;
          $display("ERROR: level %0d unexpected beat %h", level + 1, got);
        end else begin
          beat_t want;
          want = exp_q[level].pop_front();
          if (got !== want) begin
            mon_errors[level] <= mon_errors[level] + 1;
            if (mon_errors[level] < 4) begin
              $display("ERROR: level %0d beat mismatch, %0d left\n  got  %h\n  want %h", level + 1,
                       exp_q[level].size(), got, want);
            end
          end
        end
      end
    end
  end

  // Send the level-0 beats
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
    $display("%s: running only %0d named cases", "tb_pyr", case_names.size());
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

  task automatic drive_in();
    while (in_q.size() > 0) begin
      beat_t beat;
      beat = in_q.pop_front();
      while ($urandom_range(
          99
      ) < gap_pct) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_data  = beat[BEAT_W-1:0];
      in_eol   = beat[BEAT_W];
      in_eof   = beat[BEAT_W+1];
      #0.1;
      while (!in_ready) begin
        @(negedge clk);
        #0.1;
      end
      @(negedge clk);
    end
    in_valid = 1'b0;
  endtask

  // Program the pass
  task automatic start_pass(bit [2:0] kind, int w, int h, int nlevels, int k0, int k1, int k2);
    bit [31:0] fields[6];
    fields = '{w, h, nlevels, k0, k1, k2};
    pcfg = '0;
    pcfg[2:0] = kind;
    pcfg[17:6] = fields[0][11:0];
    pcfg[29:18] = fields[1][11:0];
    pcfg[32:30] = fields[2][2:0];
    pcfg[46:38] = fields[3][8:0];
    pcfg[54:47] = fields[4][7:0];
    pcfg[62:55] = fields[5][7:0];
    @(negedge clk);
    pass_start = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
  endtask

  // Run one PYR pass and check every beat of every level
  task automatic run_case(string name, int w, int h, int nlevels, int k0, int k1, int k2, int gaps,
                          int stalls, bit measure = 1'b0);
    int errors_before;
    longint limit;
    bit timeout;
    int lw;
    int lh;
    longint ideal;
    int groups;
    if (!selected(name)) return;
    errors_before = errors();
    gap_pct = gaps;
    stall_pct = stalls;
    $display("case %s: %0dx%0d levels %0d kernel %0d %0d %0d gaps %0d%% stalls %0d%%", name, w, h,
             nlevels, k0, k1, k2, gaps, stalls);

    // Level 0 with garbage above bit 9 and in the padding of the last beat
    pyr_model_size(w, h);
    for (int y = 0; y < h; y++) begin
      for (int x0 = 0; x0 < w; x0 += BEAT_PIX) begin
        beat_t beat;
        for (int lane = 0; lane < BEAT_PIX; lane++) begin
          bit [15:0] value;
          value = 16'($urandom);
          if (x0 + lane < w) pyr_model_put(y * w + x0 + lane, int'(value));
          beat[lane*16+:16] = value;
        end
        beat[BEAT_W]   = (x0 + BEAT_PIX >= w);
        beat[BEAT_W+1] = (x0 + BEAT_PIX >= w) && (y == h - 1);
        in_q.push_back(beat);
      end
    end
    pyr_model_run(w, h, nlevels, k0, k1, k2);

    // Expected beats of each level, rows start a new beat, padding is zero
    lw = w;
    lh = h;
    for (int level = 1; level <= nlevels; level++) begin
      lw = (lw + 1) >> 1;
      lh = (lh + 1) >> 1;
      for (int y = 0; y < lh; y++) begin
        for (int x0 = 0; x0 < lw; x0 += BEAT_PIX) begin
          beat_t beat;
          beat = '0;
          for (int lane = 0; lane < BEAT_PIX && x0 + lane < lw; lane++) begin
            beat[lane*16+:16] = 16'(pyr_model_get(level, y * lw + x0 + lane));
          end
          beat[BEAT_W]   = (x0 + BEAT_PIX >= lw);
          beat[BEAT_W+1] = (x0 + BEAT_PIX >= lw) && (y == lh - 1);
          exp_q[level-1].push_back(beat);
        end
      end
    end

    groups = h * ((w + 3) / 4) - 1;
    ideal = longint'(groups);
    first_take = -1;
    start_pass(KIND_PYR, w, h, nlevels, k0, k1, k2);
    checking = 1'b1;
    limit = cycle + 16 * longint'(w * h) + 64 * w + 4000;
    timeout = 1'b0;
    fork
      drive_in();
    join_none
    while (!timeout && (in_q.size() + exp_q[0].size() + exp_q[1].size() + exp_q[2].size() +
                        exp_q[3].size()) != 0) begin
      @(negedge clk);
      if (cycle > limit) timeout = 1'b1;
    end
    disable fork;
    in_valid = 1'b0;
    repeat (60) @(negedge clk);
    if (measure) begin
      $display("case %s: level 0 taken in %0d cycles, %0d at four pixels a clock", name,
               last_take - first_take, ideal);
      if (last_take - first_take > ideal + 8) begin
        $display("ERROR: level 0 took %0d cycles, at most %0d expected", last_take - first_take,
                 ideal + 8);
        tb_errors++;
      end
    end
    finish_case(name, timeout, errors_before);
  endtask

  // Close a case and recover the unit with a clear on failure
  task automatic finish_case(string name, bit timeout, int errors_before);
    bit bad;
    bad = timeout || (errors() != errors_before);
    for (int level = 0; level < LEVELS; level++) begin
      if (exp_q[level].size() != 0) begin
        $display("ERROR: case %s level %0d missing %0d beats", name, level + 1,
                 exp_q[level].size());
        bad = 1'b1;
      end
    end
    if (timeout) $display("ERROR: case %s watchdog expired", name);
    if (bad) begin
      failed++;
      $display("case %s: FAIL", name);
      do_clear();
    end else begin
      passed++;
      $display("case %s: pass", name);
    end
  endtask

  // Clear the unit and drop leftovers
  task automatic do_clear();
    @(negedge clk);
    in_valid = 1'b0;
    checking = 1'b0;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
    in_q.delete();
    for (int level = 0; level < LEVELS; level++) exp_q[level].delete();
  endtask

  // Reset the unit in mid-traffic and drop leftovers
  task automatic do_reset();
    @(negedge clk);
    in_valid = 1'b0;
    checking = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    in_q.delete();
    for (int level = 0; level < LEVELS; level++) exp_q[level].delete();
  endtask

  // Offer beats in another pass kind and expect no transfer
  task automatic run_idle(string name);
    int errors_before;
    int taken;
    if (!selected(name)) return;
    errors_before = errors();
    taken = 0;
    $display("case %s: SOLVE0 pass offered level-0 beats", name);
    start_pass(KIND_SOLVE0, 32, 4, 4, 102, 63, 14);
    checking = 1'b1;
    in_valid = 1'b1;
    in_data  = {8{$urandom}};
    in_eol   = 1'b0;
    in_eof   = 1'b0;
    repeat (64) begin
      #0.1;
      if (in_ready || lvl_valid != '0) taken++;
      @(negedge clk);
    end
    // Withdraw the offer under a clear, as the sequencer does after an abort
    do_clear();
    if (taken != 0) begin
      $display("ERROR: case %s active in %0d cycles", name, taken);
      tb_errors++;
    end
    finish_case(name, 1'b0, errors_before);
  endtask

  // Abandon a pass partway and clear
  task automatic run_clear_midway(int w, int h, bit use_reset = 1'b0);
    if (!selected(use_reset ? "reset_midway" : "clear_midway")) return;
    $display("case %s_midway: %0dx%0d cut partway", use_reset ? "reset" : "clear", w, h);
    gap_pct   = 0;
    stall_pct = 30;
    for (int i = 0; i < h / 2 * ((w + 15) / 16); i++) begin
      beat_t beat;
      for (int k = 0; k < BEAT_W / 32; k++) beat[k*32+:32] = $urandom;
      beat[BEAT_W]   = ((i + 1) % ((w + 15) / 16)) == 0;
      beat[BEAT_W+1] = 1'b0;
      in_q.push_back(beat);
    end
    start_pass(KIND_PYR, w, h, 4, 102, 63, 14);
    checking = 1'b0;
    drive_in();
    repeat (20) @(negedge clk);
    if (use_reset) do_reset();
    else do_clear();
  endtask

  // Random kernel that sums to 256
  task automatic random_kernel(output int k0, output int k1, output int k2);
    k2 = $urandom_range(40);
    k1 = $urandom_range(128 - k2);
    k0 = 256 - 2 * k1 - 2 * k2;
  endtask

  initial begin
    int seed;
    int k0;
    int k1;
    int k2;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_pyr: LINE_W %0d seed %0d", LINE_W, seed);
    rst_n = 1'b0;
    clear = 1'b0;
    pass_start = 1'b0;
    pcfg = '0;
    in_valid = 1'b0;
    in_data = '0;
    in_eol = 1'b0;
    in_eof = 1'b0;
    tb_errors = 0;
    stall_pct = 0;
    gap_pct = 0;
    checking = 1'b0;
    first_take = -1;
    last_take = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    read_cases();

    run_case("default_64x48", 64, 48, 4, 102, 63, 14, 10, 20);
    random_kernel(k0, k1, k2);
    run_case("random_37x135", 37, 135, 4, k0, k1, k2, 20, 30);
    run_case("default_270x135", 270, 135, 4, 102, 63, 14, 0, 20);
    random_kernel(k0, k1, k2);
    run_case("wide_2line", 2 * LINE_W, 5, 4, k0, k1, k2, 10, 10);
    run_case("wide_2line_odd", 2 * LINE_W - 3, 6, 3, 102, 63, 14, 0, 0);
    run_case("odd_sizes", 45, 23, 4, 102, 63, 14, 20, 20);
    run_case("one_level", 33, 17, 1, 102, 63, 14, 20, 20);
    random_kernel(k0, k1, k2);
    run_case("two_levels", 50, 9, 2, k0, k1, k2, 20, 20);
    run_case("small_8x8", 8, 8, 4, 102, 63, 14, 0, 0);
    run_case("tiny_5x3", 5, 3, 3, 102, 63, 14, 30, 30);
    // Run 4095 rows, whose level-1 flush row 4096 needs a thirteenth bit, and
    // 4094 rows beside them
    run_case("tall_7x4095", 7, 4095, 1, 102, 63, 14, 10, 10);
    run_case("tall_7x4094", 7, 4094, 1, 102, 63, 14, 10, 10);
    random_kernel(k0, k1, k2);
    run_case("tall_13x4095_two_levels", 13, 4095, 2, k0, k1, k2, 10, 10);
    run_case("tall_13x4094_two_levels", 13, 4094, 2, k0, k1, k2, 10, 10);
    run_case("impulse_kernel", 40, 12, 4, 256, 0, 0, 10, 10);
    // Recode k0 = 160 with a negative digit in the high part of its products,
    // which neither the default nor the impulse kernel has
    run_case("kernel_negative_digits", 24, 10, 2, 160, 40, 8, 0, 0);
    run_case("backpressure", 100, 20, 4, 102, 63, 14, 40, 60);
    run_case("rate_256x16", 256, 16, 4, 102, 63, 14, 0, 0, 1'b1);
    run_case("rate_1918x6", 2 * LINE_W - 2, 6, 4, 102, 63, 14, 0, 0, 1'b1);
    run_idle("solve0_kind");
    run_clear_midway(64, 16);
    run_case("after_clear", 64, 16, 4, 102, 63, 14, 20, 20);
    run_clear_midway(64, 16, 1'b1);
    run_case("after_reset", 48, 10, 4, 102, 63, 14, 0, 0);

    failed += unknown_cases();
    if (case_names.size() > 0 && passed == 0) begin
      $display("ERROR: the named cases made no check");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
