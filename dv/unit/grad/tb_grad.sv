// Gradient unit testbench

module tb_grad #(
    parameter int LINE_W = 960
);

  import "DPI-C" function void grad_model_size(
    int width,
    int height
  );
  import "DPI-C" function void grad_model_put(
    int index,
    int i0,
    int ip,
    int im
  );
  import "DPI-C" function void grad_model_run(
    int width,
    int height,
    int three,
    int p0,
    int p1,
    int d1,
    int alpha2
  );
  import "DPI-C" function longint unsigned grad_model_get(int index);
  import "DPI-C" function shortint unsigned grad_model_recip(
    int alpha2,
    int ix,
    int iy
  );

  localparam int PCFG_W = 205;

  localparam bit [2:0] KIND_PYR = 3'd0;
  localparam bit [2:0] KIND_SOLVE0 = 3'd1;
  localparam bit [2:0] KIND_SOLVE = 3'd2;
  localparam bit [2:0] KIND_GRAD = 3'd6;

  // Image patterns
  localparam int PATTERN_RANDOM = 0;
  localparam int PATTERN_CONSTANT = 1;
  localparam int PATTERN_CHECKER = 2;
  localparam int PATTERN_RAMP = 3;

  bit    clk;

  // Names given in +CASES=a,b, empty to run every case
  string wanted[$];
  bit    seen  [string];

  // Split the plusarg
  function automatic void parse_cases();
    string list;
    string name;
    if (!$value$plusargs("CASES=%s", list)) return;
    name = "";
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        if (name.len() != 0) wanted.push_back(name);
        name = "";
      end else begin
        name = {name, string'(list[i])};
      end
    end
    if (name.len() != 0) wanted.push_back(name);
  endfunction

  // Tell whether a case runs and remember the names that matched
  function automatic bit case_selected(string name);
    if (wanted.size() == 0) return 1'b1;
    foreach (wanted[i]) begin
      if (wanted[i] == name) begin
        seen[name] = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction
  logic                rst_n;
  logic                clear;
  logic                pass_start;
  logic   [PCFG_W-1:0] pcfg;

  logic                luma_valid;
  logic                luma_ready;
  logic   [      47:0] luma_data;
  logic                luma_eol;
  logic                luma_eof;
  logic                grad_valid;
  logic                grad_ready;
  logic   [      63:0] grad_data;
  logic                grad_eol;
  logic                grad_eof;

  // Standalone reciprocal for the mantissa sweep
  logic                recip_en;
  logic   [      15:0] recip_alpha2;
  logic                recip_in_valid;
  logic   [      15:0] recip_ix;
  logic   [      15:0] recip_iy;
  logic                recip_out_valid;
  // The sweep checks the reciprocal field alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [      63:0] recip_out_data;
  logic                recip_out_eol;
  logic                recip_out_eof;
  /* verilator lint_on UNUSEDSIGNAL */

  bit     [      47:0] tuple_q         [$];
  bit     [      65:0] exp_q           [$];
  bit     [      15:0] recip_exp_q     [$];
  int                  stall_pct;
  int                  gap_pct;
  int                  width;
  int                  height;
  bit                  checking;
  int                  tb_errors;
  int                  mon_errors;
  int                  recip_errors;
  int                  passed;
  int                  failed;
  longint              cycle;
  realtime             last_record_time;
  int                  in_stalls;
  bit                  count_stalls;

  always #1 clk = ~clk;

  rtm_grad #(
      .LINE_W(LINE_W)
  ) u_grad (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_luma_valid(luma_valid),
      .s_luma_ready(luma_ready),
      .s_luma_data (luma_data),
      .s_luma_eol  (luma_eol),
      .s_luma_eof  (luma_eof),
      .m_grad_valid(grad_valid),
      .m_grad_ready(grad_ready),
      .m_grad_data (grad_data),
      .m_grad_eol  (grad_eol),
      .m_grad_eof  (grad_eof)
  );

  rtm_grad_recip u_recip_only (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .en     (recip_en),
      .alpha2 (recip_alpha2),
      .s_valid(recip_in_valid),
      .s_ix   (recip_ix),
      .s_iy   (recip_iy),
      .s_it   (16'd0),
      .s_eol  (1'b0),
      .s_eof  (1'b0),
      .m_valid(recip_out_valid),
      .m_data (recip_out_data),
      .m_eol  (recip_out_eol),
      .m_eof  (recip_out_eof)
  );

  // Count cycles and input stalls. Inputs change on the falling edge and
  // handshakes are sampled shortly after it, once the logic has settled.
  always @(negedge clk) begin
    #0.2;
    cycle <= rst_n ? cycle + 1 : 0;
    if (!count_stalls) begin
      in_stalls <= 0;
    end else if (luma_valid && !luma_ready) begin
      in_stalls <= in_stalls + 1;
    end
  end

  // Check every record against the model
  always @(negedge clk) begin
    grad_ready <= ($urandom_range(99) >= stall_pct);
    #0.2;
    if (!rst_n) begin
      mon_errors <= 0;
    end else if (grad_valid && grad_ready && checking) begin
      bit [65:0] got;
      got = {grad_eof, grad_eol, grad_data};
      if (exp_q.size() == 0) begin
        mon_errors <= mon_errors + 1;
        $display("ERROR: unexpected record %h", got);
      end else begin
        bit [65:0] want;
        want = exp_q.pop_front();
        last_record_time <= $realtime;
        if (got !== want) begin
          mon_errors <= mon_errors + 1;
          $display("ERROR: record mismatch, %0d left, got %h want %h", exp_q.size(), got, want);
        end
      end
    end
  end

  // Check the standalone reciprocal
  always @(negedge clk) begin
    #0.2;
    if (!rst_n) begin
      recip_errors <= 0;
    end else if (recip_en && recip_out_valid) begin
      bit [15:0] want;
      want = recip_exp_q.pop_front();
      if (recip_out_data[63:48] !== want) begin
        recip_errors <= recip_errors + 1;
        if (recip_errors < 10) begin
          $display("ERROR: reciprocal mismatch got %h want %h", recip_out_data[63:48], want);
        end
      end
    end
  end

  // Sum of the errors seen so far
  function automatic int errors();
    return tb_errors + mon_errors + recip_errors;
  endfunction

  // Send the tuples of one frame
  task automatic drive_luma();
    int index;
    index = 0;
    while (tuple_q.size() > 0) begin
      bit [47:0] word;
      word = tuple_q.pop_front();
      while ($urandom_range(
          99
      ) < gap_pct) begin
        luma_valid = 1'b0;
        @(negedge clk);
      end
      luma_valid = 1'b1;
      luma_data  = word;
      luma_eol   = (index % width) == width - 1;
      luma_eof   = index == width * height - 1;
      #0.1;
      while (!luma_ready) begin
        @(negedge clk);
        #0.1;
      end
      @(negedge clk);
      index++;
    end
    luma_valid = 1'b0;
  endtask

  // Pixel value of a test pattern
  function automatic bit [15:0] pattern_value(int pattern, int x, int y, int frame,
                                              bit [15:0] base);
    case (pattern)
      PATTERN_CONSTANT: return base;
      PATTERN_CHECKER: return ((x + y + frame) % 2 == 0) ? 16'h0000 : 16'hFFFF;
      PATTERN_RAMP: return 16'(base + 16'(x * 1021) + 16'(y * 517) + 16'(frame * 3001));
      default: return 16'($urandom);
    endcase
  endfunction

  // Program the pass
  task automatic start_pass(bit [2:0] kind, int w, int h, bit three, int p0, int p1, int d1,
                            int alpha2);
    bit [31:0] fields[7];
    fields = '{w, h, p0, p1, d1, alpha2, 0};
    pcfg = '0;
    pcfg[2:0] = kind;
    pcfg[5:3] = 3'd1;
    pcfg[17:6] = fields[0][11:0];
    pcfg[29:18] = fields[1][11:0];
    pcfg[32:30] = 3'd4;
    pcfg[33] = three;
    pcfg[78:63] = fields[2][15:0];
    pcfg[94:79] = fields[3][15:0];
    pcfg[110:95] = fields[4][15:0];
    pcfg[126:111] = fields[5][15:0];
    @(negedge clk);
    pass_start = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;
  endtask

  // Run one SOLVE0 or GRAD pass and check every record
  task automatic run_case(string name, int w, int h, bit three, int pattern, int p0, int p1, int d1,
                          int alpha2, int gaps, int stalls, bit measure = 1'b0,
                          bit [2:0] kind = KIND_SOLVE0);
    int errors_before;
    longint limit;
    bit timeout;
    bit [15:0] base[3];
    if (!case_selected(name)) return;
    errors_before = errors();
    width = w;
    height = h;
    gap_pct = gaps;
    stall_pct = stalls;
    $display("case %s: %0dx%0d three %0d pattern %0d p0 %0d p1 %0d d1 %0d alpha2 %0d", name, w, h,
             three, pattern, p0, p1, d1, alpha2);

    // Frames and model records
    for (int frame = 0; frame < 3; frame++) base[frame] = 16'($urandom);
    grad_model_size(w, h);
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        bit [15:0] i0;
        bit [15:0] ip;
        bit [15:0] im;
        i0 = pattern_value(pattern, x, y, 0, base[0]);
        ip = pattern_value(pattern, x, y, 1, base[1]);
        im = pattern_value(pattern, x, y, 2, base[2]);
        grad_model_put(y * w + x, int'(i0), int'(ip), int'(im));
        tuple_q.push_back({im, ip, i0});
      end
    end
    grad_model_run(w, h, int'(three), p0, p1, d1, alpha2);
    for (int i = 0; i < w * h; i++) begin
      bit [63:0] record;
      record = grad_model_get(i);
      exp_q.push_back({i == w * h - 1, (i % w) == w - 1, record});
    end

    // A flat image must give the correctly rounded reciprocal of alpha2
    if (pattern == PATTERN_CONSTANT) begin
      bit [15:0] flat;
      flat = grad_model_recip(alpha2, 0, 0);
      foreach (exp_q[i]) begin
        if (exp_q[i][63:48] != flat || exp_q[i][31:0] != 32'd0) begin
          $display("ERROR: model record %0d of a flat image is %h", i, exp_q[i][63:0]);
          tb_errors++;
          break;
        end
      end
    end

    start_pass(kind, w, h, three, p0, p1, d1, alpha2);
    checking = 1'b1;
    count_stalls = measure;
    limit = cycle + 64 * longint'(w * h) + 64 * w + 4000;
    timeout = 1'b0;
    fork
      drive_luma();
    join_none
    while (!timeout && (tuple_q.size() + exp_q.size()) != 0) begin
      @(negedge clk);
      if (cycle > limit) timeout = 1'b1;
    end
    disable fork;
    luma_valid = 1'b0;
    repeat (60) @(negedge clk);
    if (measure) $display("case %s: %0d input stall cycles at full rate", name, in_stalls);
    if (measure && in_stalls > 16) begin
      $display("ERROR: %0d input stall cycles at full rate, at most 16 expected", in_stalls);
      tb_errors++;
    end
    count_stalls = 1'b0;
    finish_case(name, timeout, errors_before);
  endtask

  // Close a case and recover the unit with a clear on failure
  task automatic finish_case(string name, bit timeout, int errors_before);
    bit bad;
    bad = timeout || (errors() != errors_before) || exp_q.size() != 0;
    if (exp_q.size() != 0) $display("ERROR: case %s missing %0d records", name, exp_q.size());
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
    luma_valid = 1'b0;
    checking = 1'b0;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    @(negedge clk);
    tuple_q.delete();
    exp_q.delete();
  endtask

  // Reset the unit in mid-traffic and drop leftovers
  task automatic do_reset();
    @(negedge clk);
    luma_valid = 1'b0;
    checking = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    tuple_q.delete();
    exp_q.delete();
  endtask

  // Offer tuples in a kind the unit ignores and expect no transfer
  task automatic run_idle(string name, bit [2:0] kind);
    int errors_before;
    int taken;
    if (!case_selected(name)) return;
    errors_before = errors();
    taken = 0;
    $display("case %s: kind %0d offered tuples", name, kind);
    start_pass(kind, 8, 2, 1'b0, 9014, 3685, 7395, 1600);
    checking   = 1'b1;
    luma_valid = 1'b1;
    luma_data  = 48'({$urandom, $urandom});
    luma_eol   = 1'b0;
    luma_eof   = 1'b0;
    repeat (64) begin
      #0.1;
      if (luma_ready) taken++;
      @(negedge clk);
    end
    // Withdraw the offer under a clear, as the sequencer does after an abort
    do_clear();
    if (taken != 0) begin
      $display("ERROR: case %s input ready in %0d cycles", name, taken);
      tb_errors++;
    end
    finish_case(name, 1'b0, errors_before);
  endtask

  // Abandon a pass halfway and clear
  task automatic run_clear_midway(int w, int h, bit use_reset = 1'b0);
    if (!case_selected(use_reset ? "reset_midway" : "clear_midway")) return;
    $display("case %s_midway: %0dx%0d cut halfway", use_reset ? "reset" : "clear", w, h);
    width = w;
    height = h;
    gap_pct = 0;
    stall_pct = 30;
    for (int i = 0; i < w * h / 2; i++) tuple_q.push_back(48'({$urandom, $urandom}));
    start_pass(KIND_SOLVE0, w, h, 1'b1, 9014, 3685, 7395, 1600);
    checking = 1'b0;
    drive_luma();
    repeat (5) @(negedge clk);
    if (use_reset) do_reset();
    else do_clear();
  endtask

  // Run passes back to back, each started one clock after the last record of
  // the pass before. Odd passes take the complement of the settings before
  // them, so a stale coefficient copy corrupts every bit of its operand.
  task automatic run_back_to_back(string name, int gaps, int stalls);
    localparam int PASSES = 8;
    int sizes[PASSES][2] = '{
        '{23, 7}, '{1, 1}, '{31, 5}, '{2, 2}, '{40, 6}, '{9, 1}, '{1, 7}, '{17, 9}
    };
    int errors_before;
    longint limit;
    bit timeout;
    bit [15:0] setting[4];
    if (!case_selected(name)) return;
    errors_before = errors();
    gap_pct = gaps;
    stall_pct = stalls;
    timeout = 1'b0;
    checking = 1'b1;
    setting = '{16'd9014, 16'd3685, 16'd7395, 16'd1600};

    for (int pass = 0; pass < PASSES && !timeout; pass++) begin
      bit three;
      bit [2:0] kind;
      int w;
      int h;

      // Choose the settings of this pass
      if (pass % 2 == 1) begin
        foreach (setting[i]) setting[i] = ~setting[i];
      end else if (pass != 0) begin
        foreach (setting[i]) setting[i] = 16'($urandom);
      end
      if (setting[3] == 16'd0) setting[3] = 16'd1;
      three = pass % 2 == 1;
      kind = (pass == 4) ? KIND_GRAD : KIND_SOLVE0;
      w = sizes[pass][0];
      h = sizes[pass][1];
      $display("case %s: pass %0d kind %0d %0dx%0d three %0d p0 %0d p1 %0d d1 %0d alpha2 %0d", name,
               pass, kind, w, h, three, setting[0], setting[1], setting[2], setting[3]);

      // Frames and model records
      grad_model_size(w, h);
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          bit [47:0] tuple;
          tuple = 48'({$urandom, $urandom});
          grad_model_put(y * w + x, int'(tuple[15:0]), int'(tuple[31:16]), int'(tuple[47:32]));
          tuple_q.push_back(tuple);
        end
      end
      grad_model_run(w, h, int'(three), int'(setting[0]), int'(setting[1]), int'(setting[2]),
                     int'(setting[3]));
      for (int i = 0; i < w * h; i++) begin
        exp_q.push_back({i == w * h - 1, (i % w) == w - 1, grad_model_get(i)});
      end

      // Start the pass with its new pcfg in the same cycle
      @(negedge clk);
      pcfg = '0;
      pcfg[2:0] = kind;
      pcfg[5:3] = 3'd1;
      pcfg[17:6] = 12'(w);
      pcfg[29:18] = 12'(h);
      pcfg[32:30] = 3'd4;
      pcfg[33] = three;
      pcfg[78:63] = setting[0];
      pcfg[94:79] = setting[1];
      pcfg[110:95] = setting[2];
      pcfg[126:111] = setting[3];
      pass_start = 1'b1;

      // Check that the start follows the last record by one clock
      if (pass != 0 && $realtime - last_record_time > 2.0) begin
        $display("ERROR: case %s pass %0d started %0t after the last record", name, pass,
                 $realtime - last_record_time);
        tb_errors++;
      end

      @(negedge clk);
      pass_start = 1'b0;
      width = w;
      height = h;
      fork
        drive_luma();
      join_none

      // Wait until the monitor has taken the last record
      limit = cycle + 64 * longint'(w * h) + 64 * w + 4000;
      do begin
        @(negedge clk);
        #0.3;
        if (cycle > limit) timeout = 1'b1;
      end while (!timeout && (tuple_q.size() + exp_q.size()) != 0);
      if (timeout) $display("ERROR: case %s pass %0d watchdog expired", name, pass);
    end

    disable fork;
    luma_valid = 1'b0;
    repeat (60) @(negedge clk);
    finish_case(name, timeout, errors_before);
  endtask

  // Sweep every mantissa, then random denominators, through the reciprocal
  task automatic run_recip_sweep(int randoms);
    int errors_before;
    if (!case_selected("recip_sweep")) return;
    errors_before = errors();
    $display("case recip_sweep: alpha2 32768 to 65535 with zero gradients, %0d random", randoms);
    recip_en = 1'b1;
    for (int i = 0; i < 32768 + randoms; i++) begin
      bit [15:0] alpha2;
      bit [15:0] ix;
      bit [15:0] iy;
      if (i < 32768) begin
        alpha2 = 16'(32768 + i);
        ix = 16'd0;
        iy = 16'd0;
      end else begin
        alpha2 = (i % 7 == 0) ? 16'($urandom_range(3)) : 16'($urandom);
        ix = (i % 3 == 0) ? 16'($signed($urandom_range(64)) - 32) : 16'($urandom);
        iy = (i % 5 == 0) ? 16'($signed($urandom_range(64)) - 32) : 16'($urandom);
      end
      recip_exp_q.push_back(grad_model_recip(int'(alpha2), int'($signed(ix)), int'($signed(iy))));
      // alpha2 is a pass setting, so it is held for four cycles, longer than
      // the three the input takes to reach the adder of alpha2
      recip_alpha2 = alpha2;
      recip_ix = ix;
      recip_iy = iy;
      recip_in_valid = 1'b1;
      @(negedge clk);
      recip_in_valid = 1'b0;
      repeat (3) @(negedge clk);
    end
    recip_in_valid = 1'b0;
    repeat (20) @(negedge clk);
    recip_en = 1'b0;
    if (recip_exp_q.size() != 0) begin
      $display("ERROR: reciprocal missing %0d results", recip_exp_q.size());
      tb_errors++;
      recip_exp_q.delete();
    end
    finish_case("recip_sweep", 1'b0, errors_before);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    parse_cases();
    void'($urandom(seed));
    $display("tb_grad: LINE_W %0d seed %0d", LINE_W, seed);
    rst_n = 1'b0;
    clear = 1'b0;
    pass_start = 1'b0;
    pcfg = '0;
    luma_valid = 1'b0;
    luma_data = '0;
    luma_eol = 1'b0;
    luma_eof = 1'b0;
    recip_en = 1'b0;
    recip_alpha2 = '0;
    recip_in_valid = 1'b0;
    recip_ix = '0;
    recip_iy = '0;
    tb_errors = 0;
    stall_pct = 0;
    checking = 1'b0;
    count_stalls = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_recip_sweep(20000);
    run_case("two_frame", 37, 13, 1'b0, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 20, 20);
    run_case("three_frame", 37, 13, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 20, 20);
    run_case("two_frame_coef", 24, 10, 1'b0, PATTERN_RANDOM, $urandom_range(65535), $urandom_range(
             65535), $urandom_range(65535), $urandom_range(65535), 10, 30);
    run_case("three_frame_coef", 24, 10, 1'b1, PATTERN_RANDOM, $urandom_range(65535),
             $urandom_range(65535), $urandom_range(65535), $urandom_range(65535), 30, 10);
    run_case("flat_two_frame", 20, 6, 1'b0, PATTERN_CONSTANT, 9014, 3685, 7395, 1600, 10, 10);
    run_case("flat_three_frame", 20, 6, 1'b1, PATTERN_CONSTANT, 9014, 3685, 7395, $urandom_range(
             1, 65535), 10, 10);
    run_case("flat_alpha_max", 9, 4, 1'b0, PATTERN_CONSTANT, 9014, 3685, 7395, 65535, 0, 0);
    run_case("flat_alpha_one", 9, 4, 1'b1, PATTERN_CONSTANT, 9014, 3685, 7395, 1, 0, 0);
    run_case("checker_max_coef", 16, 8, 1'b0, PATTERN_CHECKER, 65535, 65535, 65535, 1600, 10, 10);
    run_case("checker_tri_max_coef", 16, 8, 1'b1, PATTERN_CHECKER, 65535, 65535, 65535, 1600, 10,
             10);
    run_case("ramp_tri", 30, 7, 1'b1, PATTERN_RAMP, 9014, 3685, 7395, 1600, 20, 20);
    run_case("size_1x1", 1, 1, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 0, 0);
    run_case("size_1x7", 1, 7, 1'b0, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 20, 20);
    run_case("size_9x1", 9, 1, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 20, 20);
    run_case("size_2x2", 2, 2, 1'b0, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 20, 20);
    run_case("full_line", LINE_W, 3, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 10, 20);
    run_case("backpressure", 33, 9, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 40, 60);
    run_case("rate", 96, 12, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 0, 0, 1'b1);
    run_back_to_back("back_to_back", 0, 0);
    run_back_to_back("back_to_back_stall", 20, 50);
    run_idle("pyr_kind", KIND_PYR);
    run_idle("solve_kind", KIND_SOLVE);
    run_clear_midway(30, 8);
    run_case("after_clear", 30, 8, 1'b0, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 20, 20);
    run_clear_midway(30, 8, 1'b1);
    run_case("after_reset", 29, 7, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 0, 0);

    // Compute in GRAD exactly as in SOLVE0
    run_case("grad_two_frame", 37, 13, 1'b0, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 20, 20, 1'b0,
             KIND_GRAD);
    run_case("grad_three_frame", 31, 9, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 20, 20, 1'b0,
             KIND_GRAD);
    run_case("grad_full_line", LINE_W, 3, 1'b1, PATTERN_RANDOM, 9014, 3685, 7395, 1600, 10, 20,
             1'b0, KIND_GRAD);

    foreach (wanted[i]) begin
      if (!seen.exists(wanted[i])) begin
        $display("ERROR: no case is named %s", wanted[i]);
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
