// Warp unit testbench

module rtm_warp_tb #(
    parameter integer LINE_W = 960,
    parameter integer TRI_EN = 1
);

  // The shared header has more constants than the testbench needs
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  import "DPI-C" function int warp_case_build(
    input int w,
    input int h,
    input int tri_mode,
    input int coarsest,
    input int kind,
    input int p0,
    input int p1,
    input int seed
  );
  import "DPI-C" function int warp_flow_word(input int index);
  import "DPI-C" function int warp_frame_pixel(
    input int frame,
    input int index
  );
  import "DPI-C" function int warp_expect_up(input int index);
  import "DPI-C" function int warp_expect_sample(
    input int frame,
    input int index
  );
  import "DPI-C" function int warp_expect_clamped();

  localparam int FLOW_ZERO = 0;
  localparam int FLOW_CONST = 1;
  localparam int FLOW_SMOOTH = 2;
  localparam int FLOW_RANDOM = 3;

  // Input stream numbers
  localparam int IN_I0 = 0;
  localparam int IN_IP = 1;
  localparam int IN_IM = 2;
  localparam int IN_FLOW = 3;

  // Distance of the last loadable row from the row being read
  localparam int LAST_FREE = RTM_WARP_ROWS - RTM_WARP_BELOW;

  // One Q6 pixel
  localparam int PX = 64;

  logic clk;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic pass_start = 1'b0;
  logic [RTM_PCFG_W-1:0] pcfg = '0;

  logic [3:0] in_valid = '0;
  logic [3:0] in_eol = '0;
  logic [3:0] in_eof = '0;
  logic [255:0] in_data[4];
  wire [3:0] in_ready;

  wire m_luma_valid;
  logic m_luma_ready;
  wire [RTM_TUPLE_W-1:0] m_luma_data;
  wire m_luma_eol;
  wire m_luma_eof;
  wire m_up_valid;
  logic m_up_ready;
  wire [RTM_PIX_FLOW_W-1:0] m_up_data;
  wire m_up_eol;
  wire m_up_eof;
  wire [31:0] clamped;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  rtm_warp #(
      .LINE_W(LINE_W),
      .TRI_EN(TRI_EN)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_i0_valid  (in_valid[IN_I0]),
      .s_i0_ready  (in_ready[IN_I0]),
      .s_i0_data   (in_data[IN_I0]),
      .s_i0_eol    (in_eol[IN_I0]),
      .s_i0_eof    (in_eof[IN_I0]),
      .s_ip_valid  (in_valid[IN_IP]),
      .s_ip_ready  (in_ready[IN_IP]),
      .s_ip_data   (in_data[IN_IP]),
      .s_ip_eol    (in_eol[IN_IP]),
      .s_ip_eof    (in_eof[IN_IP]),
      .s_im_valid  (in_valid[IN_IM]),
      .s_im_ready  (in_ready[IN_IM]),
      .s_im_data   (in_data[IN_IM]),
      .s_im_eol    (in_eol[IN_IM]),
      .s_im_eof    (in_eof[IN_IM]),
      .s_flow_valid(in_valid[IN_FLOW]),
      .s_flow_ready(in_ready[IN_FLOW]),
      .s_flow_data (in_data[IN_FLOW]),
      .s_flow_eol  (in_eol[IN_FLOW]),
      .s_flow_eof  (in_eof[IN_FLOW]),
      .m_luma_valid(m_luma_valid),
      .m_luma_ready(m_luma_ready),
      .m_luma_data (m_luma_data),
      .m_luma_eol  (m_luma_eol),
      .m_luma_eof  (m_luma_eof),
      .m_up_valid  (m_up_valid),
      .m_up_ready  (m_up_ready),
      .m_up_data   (m_up_data),
      .m_up_eol    (m_up_eol),
      .m_up_eof    (m_up_eof),
      .clamped     (clamped)
  );

  // Case settings shared with the monitors
  int case_w;
  int case_h;
  bit case_tri;
  bit case_tri_request;
  bit case_coarsest;
  int ready_pct;
  bit [3:0] may_ready;
  bit expect_luma;
  bit expect_up;
  bit abort_case;

  // Monitor state
  int out_index;
  int errors;
  int cycle;
  int first_out_cycle;
  int last_out_cycle;

  int ahead_loads;

  int passed = 0;
  int failed = 0;

  // Names of +CASES=a,b, with an underscore for each space of a case name
  string wanted[$];
  bit seen[string];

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
  function automatic bit case_selected(input string name);
    string key;
    if (wanted.size() == 0) return 1'b1;
    key = name;
    for (int i = 0; i < key.len(); i++) begin
      if (key[i] == " ") key[i] = "_";
    end
    foreach (wanted[i]) begin
      if (wanted[i] == key) begin
        seen[key] = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Count cycles and drive output ready at random
  initial begin
    m_luma_ready = 1'b0;
    m_up_ready   = 1'b0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      m_luma_ready <= ($urandom_range(99) < ready_pct);
      m_up_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // Count loads of the last free row while the read stage sits at the top of its window
  initial
    forever begin
      @(negedge clk);
      if (u_dut.u_cache_ip.write && u_dut.u_sample_ip.valid_reg[7] &&
          int'(u_dut.u_cache_ip.row_reg) == int'(u_dut.read_row_reg) + LAST_FREE) begin
        ahead_loads++;
      end
    end

  // Check every output against the model and every idle port, between edges
  initial
    forever begin
      @(negedge clk);
      if (rst_n && !clear) begin
        for (int s = 0; s < 4; s++) begin
          if (in_ready[s] && !may_ready[s]) begin
            if (errors < 10) $display("  ERROR: input %0d ready when it must not be read", s);
            errors++;
          end
        end
        if (m_luma_valid && !expect_luma) begin
          if (errors < 10) $display("  ERROR: m_luma valid outside SOLVE0");
          errors++;
        end
        if (m_up_valid && !expect_up) begin
          if (errors < 10) $display("  ERROR: m_up valid outside an upsampling pass");
          errors++;
        end
        if (m_luma_valid && m_luma_ready && expect_luma) begin
          check_luma();
        end
        if (m_up_valid && m_up_ready && expect_up) begin
          check_up();
        end
      end
    end

  function automatic bit check_flags(input int index, input bit eol, input bit eof);
    bit want_eol = ((index % case_w) == case_w - 1);
    bit want_eof = (index == case_w * case_h - 1);
    return (eol == want_eol) && (eof == want_eof);
  endfunction

  task automatic check_luma();
    logic [15:0] i0 = 16'(warp_frame_pixel(0, out_index));
    logic [15:0] ip = 16'(warp_expect_sample(1, out_index));
    logic [15:0] im = case_tri ? 16'(warp_expect_sample(2, out_index)) : 16'd0;
    logic [47:0] want = {im, ip, i0};
    if (out_index >= case_w * case_h) begin
      if (errors < 10) $display("  ERROR: extra tuple %0d", out_index);
      errors++;
    end else if (m_luma_data !== want || !check_flags(out_index, m_luma_eol, m_luma_eof)) begin
      if (errors < 10) begin
        $display("  ERROR: tuple (%0d, %0d) got %h eol %0d eof %0d, model %h", out_index % case_w,
                 out_index / case_w, m_luma_data, m_luma_eol, m_luma_eof, want);
      end
      errors++;
    end
    if (out_index == 0) first_out_cycle <= cycle;
    last_out_cycle <= cycle;
    out_index++;
  endtask

  task automatic check_up();
    int want = (out_index < case_w * case_h) ? warp_expect_up(out_index) : 0;
    if (out_index >= case_w * case_h) begin
      if (errors < 10) $display("  ERROR: extra U %0d", out_index);
      errors++;
    end else if (m_up_data !== want || !check_flags(out_index, m_up_eol, m_up_eof)) begin
      if (errors < 10) begin
        $display("  ERROR: U (%0d, %0d) got %h eol %0d eof %0d, model %h", out_index % case_w,
                 out_index / case_w, m_up_data, m_up_eol, m_up_eof, want);
      end
      errors++;
    end
    if (out_index == 0) first_out_cycle <= cycle;
    last_out_cycle <= cycle;
    out_index++;
  endtask

  // Send one input plane as beats, with random gaps
  task automatic drive_stream(input int stream, input int valid_pct);
    int per_beat = (stream == IN_FLOW) ? 8 : 16;
    int item_w = (stream == IN_FLOW) ? 32 : 16;
    int items = (stream == IN_FLOW) ? (case_w + 1) / 2 : case_w;
    int rows = (stream == IN_FLOW) ? (case_h + 1) / 2 : case_h;
    int beats = (items + per_beat - 1) / per_beat;
    bit taken;
    for (int row = 0; row < rows && !abort_case; row++) begin
      for (int beat = 0; beat < beats && !abort_case; beat++) begin
        logic [255:0] data = '0;
        for (int lane = 0; lane < per_beat; lane++) begin
          int col = beat * per_beat + lane;
          if (col < items) begin
            int value = (stream == IN_FLOW) ? warp_flow_word(
                row * items + col
            ) : warp_frame_pixel(
                stream, row * items + col
            );
            if (item_w == 32) data[lane*32+:32] = value;
            else data[lane*16+:16] = value[15:0];
          end
        end
        // Drop valid only for a gap, so a beat never sees two updates in one step
        while ($urandom_range(
            99
        ) >= valid_pct && !abort_case) begin
          in_valid[stream] <= 1'b0;
          @(posedge clk);
        end
        in_valid[stream] <= 1'b1;
        in_data[stream]  <= data;
        in_eol[stream]   <= (beat == beats - 1);
        in_eof[stream]   <= (beat == beats - 1) && (row == rows - 1);
        // Sample ready between edges, where it has settled
        do begin
          @(negedge clk);
          taken = in_ready[stream];
          @(posedge clk);
        end while (!taken && !abort_case);
      end
    end
    // An abandoned beat stays valid until clear
    if (!abort_case) in_valid[stream] <= 1'b0;
  endtask

  task automatic pulse_pass(input logic [2:0] kind);
    pcfg <= '0;
    pcfg[RTM_PCFG_KIND_LSB+:3] <= kind;
    pcfg[RTM_PCFG_WIDTH_LSB+:RTM_DIM_W] <= RTM_DIM_W'(case_w);
    pcfg[RTM_PCFG_HEIGHT_LSB+:RTM_DIM_W] <= RTM_DIM_W'(case_h);
    pcfg[RTM_PCFG_TRI_BIT] <= case_tri_request;
    pcfg[RTM_PCFG_COARSEST_BIT] <= case_coarsest;
    pass_start <= 1'b1;
    @(posedge clk);
    pass_start <= 1'b0;
  endtask

  // Run one pass and check it against the model
  task automatic run_case(input string name, input logic [2:0] kind, input int w, input int h,
                          input bit tri_mode, input bit coarsest, input int flow_kind, input int p0,
                          input int p1, input int seed, input int i0_pct, input int ip_pct,
                          input int im_pct, input int flow_pct, input int out_pct,
                          input int min_clamped, input bit check_rate, input int stop_after,
                          input bit need_ahead = 1'b0);
    int expect_clamped;
    int total = w * h;
    int limit = 40 * total + 20000;
    int start_cycle;
    bit is_solve = (kind == RTM_PASS_SOLVE0) || (kind == RTM_PASS_GRAD);
    bit is_up_only = (kind == RTM_PASS_FINAL) || (kind == RTM_PASS_PROP) || (kind == RTM_PASS_ZERO);
    if (!case_selected(name)) return;
    $display("warp: %s started (%0d x %0d)", name, w, h);
    case_w = w;
    case_h = h;
    case_tri = tri_mode && (TRI_EN != 0);
    case_tri_request = tri_mode;
    case_coarsest = coarsest;
    expect_clamped = warp_case_build(w, h, int'(case_tri), int'(coarsest), flow_kind, p0, p1, seed);
    errors = 0;
    out_index = 0;
    ahead_loads = 0;
    abort_case = 1'b0;
    ready_pct = out_pct;
    may_ready[IN_I0] = is_solve;
    may_ready[IN_IP] = is_solve;
    may_ready[IN_IM] = is_solve && case_tri;
    may_ready[IN_FLOW] = (is_solve || is_up_only) && !coarsest;
    expect_luma = is_solve;
    expect_up = is_up_only;
    pulse_pass(kind);
    start_cycle = cycle;
    fork
      begin
        if (is_solve) begin
          fork
            drive_stream(IN_I0, i0_pct);
            drive_stream(IN_IP, ip_pct);
            if (case_tri) drive_stream(IN_IM, im_pct);
            if (!coarsest) drive_stream(IN_FLOW, flow_pct);
          join
        end else if (is_up_only && !coarsest) begin
          drive_stream(IN_FLOW, flow_pct);
        end else if (!is_up_only) begin
          // Offer every stream to a unit that must leave them alone
          fork
            drive_stream(IN_I0, 100);
            drive_stream(IN_IP, 100);
            drive_stream(IN_IM, 100);
            drive_stream(IN_FLOW, 100);
          join
        end
      end
      begin
        if (is_solve || is_up_only) begin
          int goal = (stop_after > 0) ? stop_after : total;
          while (out_index < goal && cycle - start_cycle < limit) @(posedge clk);
          if (out_index < goal) begin
            $display("  ERROR: watchdog, %0d of %0d outputs after %0d cycles", out_index, goal,
                     limit);
            $display(
                "  state: U valid %0d, I0 valid %0d, rows %0d, output row %0d, coarse rows %0d",
                u_dut.up_valid, u_dut.i0_valid, u_dut.ip_loaded, u_dut.y_reg,
                u_dut.u_up.fill_row_reg);
            errors++;
          end
        end else begin
          repeat (200) @(posedge clk);
        end
        abort_case = 1'b1;
      end
    join

    if (stop_after > 0 || errors != 0 || !(is_solve || is_up_only)) begin
      // Abandon the pass with clear, as after an abort, and expect silence
      clear <= 1'b1;
      in_valid <= '0;
      @(posedge clk);
      clear <= 1'b0;
      may_ready   = '0;
      expect_luma = 1'b0;
      expect_up   = 1'b0;
      repeat (20) @(posedge clk);
    end
    if (stop_after == 0) begin
      // Let stray outputs show up, then check the count
      repeat (50) @(posedge clk);
      if (is_solve && clamped != expect_clamped) begin
        $display("  ERROR: clamped %0d, model %0d", clamped, expect_clamped);
        errors++;
      end
      if (!is_solve && clamped != 0) begin
        $display("  ERROR: clamped %0d after a pass without sampling", clamped);
        errors++;
      end
      if (expect_clamped < min_clamped) begin
        $display("  ERROR: case meant to clamp at least %0d samples, model clamps %0d",
                 min_clamped, expect_clamped);
        errors++;
      end
      if (need_ahead) begin
        $display("  %0d row loads while the read stage was 35 rows behind", ahead_loads);
        if (ahead_loads == 0) begin
          $display("  ERROR: the case never loaded the last free row during a read");
          errors++;
        end
      end
      if (check_rate) begin
        real rate = real'(total - 1) / real'(last_out_cycle - first_out_cycle);
        $display("  rate %0.3f outputs a clock after the first output", rate);
        if (rate < 0.9) begin
          $display("  ERROR: rate below 0.9");
          errors++;
        end
      end
    end
    expect_luma = 1'b0;
    expect_up   = 1'b0;
    may_ready   = '0;
    if (errors == 0) begin
      passed++;
      $display("warp: %s passed (%0d outputs, %0d clamped, %0d cycles)", name, out_index, clamped,
               cycle - start_cycle);
    end else begin
      failed++;
      $display("warp: %s FAILED with %0d errors", name, errors);
      clear <= 1'b1;
      in_valid <= '0;
      @(posedge clk);
      clear <= 1'b0;
      @(posedge clk);
    end
  endtask

  int wide = LINE_W;
  int seed = 1;

  // Case list
  initial begin
    in_data[0] = '0;
    in_data[1] = '0;
    in_data[2] = '0;
    in_data[3] = '0;
    ready_pct = 100;
    may_ready = '0;
    expect_luma = 1'b0;
    expect_up = 1'b0;
    cycle = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    parse_cases();

    if (TRI_EN != 0) begin
      run_case("zero flow", RTM_PASS_SOLVE0, 64, 40, 0, 0, FLOW_ZERO, 0, 0, seed++, 100, 100, 100,
               100, 100, 0, 0, 0);
      run_case("constant flow with fractions", RTM_PASS_SOLVE0, 100, 50, 0, 0, FLOW_CONST, 37, -83,
               seed++, 70, 70, 70, 70, 70, 0, 0, 0);
      run_case("random smooth flow", RTM_PASS_SOLVE0, 120, 68, 0, 0, FLOW_SMOOTH, 300, 250, seed++,
               60, 80, 80, 60, 70, 0, 0, 0);
      run_case("flow off the left edge", RTM_PASS_SOLVE0, 48, 36, 0, 0, FLOW_CONST, -30 * PX, 5,
               seed++, 80, 80, 80, 80, 80, 0, 0, 0);
      run_case("flow off the right edge", RTM_PASS_SOLVE0, 48, 36, 0, 0, FLOW_CONST, 30 * PX, -7,
               seed++, 80, 80, 80, 80, 80, 0, 0, 0);
      run_case("flow off the top", RTM_PASS_SOLVE0, 40, 70, 0, 0, FLOW_CONST, 11, -20 * PX, seed++,
               80, 80, 80, 80, 80, 1, 0, 0);
      run_case("flow off the bottom", RTM_PASS_SOLVE0, 40, 70, 0, 0, FLOW_CONST, -13, 20 * PX,
               seed++, 80, 80, 80, 80, 80, 1, 0, 0);
      run_case("large random flow", RTM_PASS_SOLVE0, 72, 60, 1, 0, FLOW_RANDOM, 0, 0, seed++, 70,
               70, 70, 70, 70, 1, 0, 0);
      run_case("flow 40 rows down", RTM_PASS_SOLVE0, 64, 120, 0, 0, FLOW_CONST, 21, 20 * PX, seed++,
               90, 90, 90, 90, 80, 1, 0, 0);
      run_case("flow 40 rows up", RTM_PASS_SOLVE0, 64, 120, 0, 0, FLOW_CONST, -21, -20 * PX, seed++,
               90, 90, 90, 90, 80, 1, 0, 0);
      run_case("smooth flow beyond the window", RTM_PASS_SOLVE0, 96, 135, 1, 0, FLOW_SMOOTH,
               25 * PX, 22 * PX, seed++, 80, 80, 80, 80, 80, 1, 0, 0);
      run_case("wide level, 200 left and 32 up", RTM_PASS_SOLVE0, wide, 80, 0, 0, FLOW_CONST,
               -100 * PX, -16 * PX, seed++, 100, 100, 100, 100, 35, 0, 0, 0, 1);
      run_case("three frames with both caches", RTM_PASS_SOLVE0, 130, 75, 1, 0, FLOW_SMOOTH,
               12 * PX, 9 * PX, seed++, 75, 75, 75, 75, 75, 0, 0, 0);
      run_case("coarsest level", RTM_PASS_SOLVE0, 60, 34, 1, 1, FLOW_RANDOM, 0, 0, seed++, 80, 80,
               80, 80, 80, 0, 0, 0);
      run_case("narrowest level", RTM_PASS_SOLVE0, 4, 4, 1, 0, FLOW_SMOOTH, 3 * PX, 2 * PX, seed++,
               70, 70, 70, 70, 70, 0, 0, 0);
      run_case("odd width and 135 rows", RTM_PASS_SOLVE0, 121, 135, 0, 0, FLOW_SMOOTH, 8 * PX,
               30 * PX, seed++, 80, 80, 80, 80, 80, 0, 0, 0);
      run_case("full line length", RTM_PASS_SOLVE0, wide, 36, 1, 0, FLOW_SMOOTH, 10 * PX, 6 * PX,
               seed++, 90, 90, 90, 90, 90, 0, 0, 0);
      run_case("slow warped frame", RTM_PASS_SOLVE0, 80, 72, 1, 0, FLOW_SMOOTH, 5 * PX, 5 * PX,
               seed++, 90, 3, 60, 90, 90, 0, 0, 0);
      run_case("slow unwarped frame and coarse flow", RTM_PASS_SOLVE0, 70, 45, 1, 0, FLOW_SMOOTH,
               9 * PX, 3 * PX, seed++, 3, 90, 90, 2, 90, 0, 0, 0);
      run_case("slow output", RTM_PASS_SOLVE0, 80, 72, 1, 0, FLOW_SMOOTH, 5 * PX, 38 * PX, seed++,
               100, 100, 100, 100, 10, 1, 0, 0);
      run_case("back to back one", RTM_PASS_SOLVE0, 50, 41, 1, 0, FLOW_SMOOTH, 7 * PX, 7 * PX,
               seed++, 100, 100, 100, 100, 100, 0, 0, 0);
      run_case("back to back two", RTM_PASS_SOLVE0, 33, 19, 0, 0, FLOW_SMOOTH, 7 * PX, 7 * PX,
               seed++, 100, 100, 100, 100, 100, 0, 0, 0);
      run_case("cleared mid pass", RTM_PASS_SOLVE0, 90, 60, 1, 0, FLOW_SMOOTH, 7 * PX, 7 * PX,
               seed++, 80, 80, 80, 80, 80, 0, 0, 1234);
      run_case("after clear", RTM_PASS_SOLVE0, 90, 60, 1, 0, FLOW_SMOOTH, 7 * PX, 7 * PX, seed++,
               80, 80, 80, 80, 80, 0, 0, 0);
      run_case("final pass upsampling", RTM_PASS_FINAL, 117, 67, 0, 0, FLOW_RANDOM, 0, 0, seed++,
               100, 100, 100, 60, 60, 0, 0, 0);
      run_case("prop pass upsampling", RTM_PASS_PROP, wide, 21, 1, 0, FLOW_SMOOTH, 90 * PX, 70 * PX,
               seed++, 100, 100, 100, 30, 90, 0, 0, 0);
      run_case("zero pass upsampling", RTM_PASS_ZERO, 5, 9, 0, 0, FLOW_RANDOM, 0, 0, seed++, 100,
               100, 100, 50, 50, 0, 0, 0);
      run_case("zero pass at the coarsest level", RTM_PASS_ZERO, 30, 17, 0, 1, FLOW_RANDOM, 0, 0,
               seed++, 100, 100, 100, 100, 70, 0, 0, 0);
      run_case("pyramid pass is idle", RTM_PASS_PYR, 64, 32, 1, 0, FLOW_ZERO, 0, 0, seed++, 100,
               100, 100, 100, 100, 0, 0, 0);
      run_case("solver pass is idle", RTM_PASS_SOLVE, 64, 32, 1, 0, FLOW_ZERO, 0, 0, seed++, 100,
               100, 100, 100, 100, 0, 0, 0);
      run_case("steady rate", RTM_PASS_SOLVE0, wide, 120, 1, 0, FLOW_SMOOTH, 20 * PX, 20 * PX,
               seed++, 100, 100, 100, 100, 100, 0, 1, 0);
      run_case("steady upsampling rate", RTM_PASS_ZERO, wide, 40, 0, 0, FLOW_SMOOTH, 50 * PX,
               50 * PX, seed++, 100, 100, 100, 100, 100, 0, 1, 0);

      // Warp in GRAD as in SOLVE0, against the same model output
      run_case("grad pass warps as solve0", RTM_PASS_GRAD, 121, 70, 1, 0, FLOW_SMOOTH, 25 * PX,
               22 * PX, seed++, 80, 80, 80, 80, 80, 1, 0, 0);
      run_case("grad pass at the full line", RTM_PASS_GRAD, wide, 40, 0, 0, FLOW_CONST, -100 * PX,
               -16 * PX, seed++, 90, 90, 90, 90, 70, 0, 0, 0);
      run_case("grad pass at the coarsest level", RTM_PASS_GRAD, 60, 34, 1, 1, FLOW_RANDOM, 0, 0,
               seed++, 80, 80, 80, 80, 80, 0, 0, 0);
    end else begin
      run_case("two frames, no second cache", RTM_PASS_SOLVE0, 100, 60, 0, 0, FLOW_SMOOTH, 10 * PX,
               10 * PX, seed++, 80, 80, 80, 80, 80, 0, 0, 0);
      run_case("three-frame request ignored", RTM_PASS_SOLVE0, 64, 40, 1, 0, FLOW_SMOOTH, 6 * PX,
               6 * PX, seed++, 80, 80, 80, 80, 80, 0, 0, 0);
      run_case("full line length", RTM_PASS_SOLVE0, wide, 50, 0, 0, FLOW_SMOOTH, 20 * PX, 40 * PX,
               seed++, 90, 90, 90, 90, 70, 1, 0, 0);
      run_case("odd width and 135 rows", RTM_PASS_SOLVE0, wide - 1, 135, 0, 0, FLOW_RANDOM, 0, 0,
               seed++, 80, 80, 80, 80, 80, 1, 0, 0);
      run_case("prop pass upsampling", RTM_PASS_PROP, wide, 31, 0, 0, FLOW_RANDOM, 0, 0, seed++,
               100, 100, 100, 70, 70, 0, 0, 0);
      run_case("steady rate", RTM_PASS_SOLVE0, wide, 100, 0, 0, FLOW_SMOOTH, 20 * PX, 20 * PX,
               seed++, 100, 100, 100, 100, 100, 0, 1, 0);
      run_case("steady upsampling rate", RTM_PASS_FINAL, wide, 40, 0, 0, FLOW_SMOOTH, 50 * PX,
               50 * PX, seed++, 100, 100, 100, 100, 100, 0, 1, 0);
      run_case("grad pass warps as solve0", RTM_PASS_GRAD, wide - 1, 60, 0, 0, FLOW_RANDOM, 0, 0,
               seed++, 80, 80, 80, 80, 80, 1, 0, 0);
    end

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
