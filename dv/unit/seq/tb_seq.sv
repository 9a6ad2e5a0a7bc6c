// Sequencer testbench

module tb_seq #(
    parameter int STAGES   = 32,
    parameter int LINE_W   = 960,
    parameter int CHAINS   = 1,
    parameter int CHAIN_W  = LINE_W,
    parameter int SPAD_EN  = 1,
    parameter int SPAD_KIB = 512,
    parameter int POST_EN  = 1,
    parameter int TRI_EN   = 1
);

  // The shared definitions hold many constants this testbench does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int JOB_TIMEOUT = 200000;
  localparam int NCH = 11;
  localparam int MEASURE_SLACK = 4;

  // Pass kinds
  localparam int K_PYR = 0;
  localparam int K_SOLVE0 = 1;
  localparam int K_SOLVE = 2;
  localparam int K_FINAL = 3;
  localparam int K_PROP = 4;
  localparam int K_ZERO = 5;
  localparam int K_GRAD = 6;

  // Stripe line, stripe core width and whether this build can stripe at all.
  // With two chains the line is the pair's width limit.
  localparam int PAIR_W = 2 * ((CHAIN_W - STAGES) / 8 * 8);
  localparam int STRIPE_W = (CHAINS == 2) ? PAIR_W : CHAIN_W;
  localparam int CORE = STRIPE_W - 2 * STAGES;
  localparam int STRIPE_CORE = STRIPE_W - 2 * STAGES;
  localparam bit STRIPE_FITS = STRIPE_CORE > 0 && STRIPE_CORE % 8 == 0 && STAGES % 8 == 0;
  localparam bit STRIPED_BUILD = (STRIPE_W < LINE_W) && (CHAINS == 1 || STRIPE_FITS);
  // Level 3, whose planes can sit in the scratchpad, is at most LINE_W / 4 wide
  localparam bit SPAD_STRIPES = ((LINE_W + 3) / 4 > STRIPE_W);

  typedef struct {
    bit [31:0] tag;
    bit [1:0]  flags;
    bit [31:0] in_base;
    bit [31:0] in_stride;
    bit [31:0] pyr_base;
    bit [31:0] prev_base;
    bit [31:0] prev2_base;
    bit [31:0] work_base;
    bit [31:0] flow_base;
    bit [31:0] flow_stride;
    bit [31:0] conf_base;
    bit [31:0] conf_stride;
    int        width;
    int        height;
    int        levels;
    bit        tri_mode;
    int        caps[4];
    int        thresh;
    longint    budget;
    int        alpha2;
    int        k0,          k1, k2;
    int        p0,          p1, d1;
    int        gain;
    bit [15:0] attr;
  } job_t;

  typedef struct {
    int        channel;
    bit [31:0] base;
    int        row_bytes;
    int        rows;
    bit [31:0] stride;
    bit        target;
  } cmd_t;

  typedef struct {
    int         kind;
    int         level;
    bit [RTM_PCFG_W-1:0] pcfg;
    bit         rd0_pyr;
    bit         g_mem;
    longint     t_start;
    longint     t_end;
    bit         completed;
    longint     acc_sum;
    bit         acc_given;
    int         clamped;
  } pass_t;

  // Fault injected into one job
  typedef enum {
    FAULT_NONE,
    FAULT_ABORT,
    FAULT_AXI,
    FAULT_AXI_IN_ABORT
  } fault_t;

  bit clk;
  bit rst_n;

  // Context 0 signals, and context 1 signals driven by the two-context cases
  logic desc_valid;
  wire desc_ready;
  logic [582:0] desc_data;
  wire cmpl_valid;
  logic cmpl_ready;
  wire [287:0] cmpl_data;
  logic abort_cmd;
  logic err_clear_cmd;
  wire busy;
  wire halted;
  wire aborting;
  wire err_valid;
  wire [7:0] err_code;
  wire [3:0] err_channel;
  wire [1:0] err_resp;
  wire [31:0] err_addr;
  logic desc1_valid;
  wire desc1_ready;
  logic [582:0] desc1_data;
  wire cmpl1_valid;
  logic cmpl1_ready;
  wire [287:0] cmpl1_data;
  logic abort1_cmd;
  logic err_clear1_cmd;
  wire busy1;
  wire halted1;
  wire aborting1;
  wire err_valid1;
  wire [7:0] err_code1;
  wire [3:0] err_channel1;
  wire [1:0] err_resp1;
  wire [31:0] err_addr1;
  logic [7:0] desc_count;
  logic [1:0] sched_mode;
  wire [1:0] preempted;
  wire [1:0] saved;
  wire [1:0] drained;
  wire gdrained;
  wire running;
  wire run_ctx;
  wire [1:0] mode;
  wire dma_copy;
  wire ch_cmd_valid;
  wire [3:0] ch_cmd_channel;
  wire [31:0] ch_cmd_base;
  wire [15:0] ch_cmd_row_bytes;
  wire [11:0] ch_cmd_rows;
  wire [31:0] ch_cmd_stride;
  wire ch_cmd_target;
  logic [10:0] ch_busy;
  wire dma_abort;
  wire dma_clear;
  wire dma_count_clear;
  logic dma_drained;
  logic dma_err_valid;
  logic [3:0] dma_err_channel;
  logic [31:0] dma_err_addr;
  logic [1:0] dma_err_resp;
  logic [31:0] dma_rd_bytes;
  logic [31:0] dma_wr_bytes;
  wire [15:0] dma_attr;
  wire [RTM_PCFG_W-1:0] pcfg;
  wire pass_start;
  wire dp_clear;
  wire route_rd0_pyr;
  wire route_g_mem;
  logic [47:0] iter_acc_sum;
  logic iter_acc_valid;
  logic [31:0] warp_clamped;

  rtm_seq #(
      .STAGES  (STAGES),
      .LINE_W  (LINE_W),
      .CHAINS  (CHAINS),
      .CHAIN_W (CHAIN_W),
      .SPAD_EN (SPAD_EN),
      .SPAD_KIB(SPAD_KIB),
      .POST_EN (POST_EN),
      .TRI_EN  (TRI_EN)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_desc_valid    ({desc1_valid, desc_valid}),
      .s_desc_ready    ({desc1_ready, desc_ready}),
      .s_desc_data     ({desc1_data, desc_data}),
      .desc_count      (desc_count),
      .m_cmpl_valid    ({cmpl1_valid, cmpl_valid}),
      .m_cmpl_ready    ({cmpl1_ready, cmpl_ready}),
      .m_cmpl_data     ({cmpl1_data, cmpl_data}),
      .abort_cmd       ({abort1_cmd, abort_cmd}),
      .err_clear_cmd   ({err_clear1_cmd, err_clear_cmd}),
      .sched_mode      (sched_mode),
      .busy            ({busy1, busy}),
      .halted          ({halted1, halted}),
      .aborting        ({aborting1, aborting}),
      .preempted       (preempted),
      .saved           (saved),
      .drained         (drained),
      .gdrained        (gdrained),
      .running         (running),
      .run_ctx         (run_ctx),
      .mode            (mode),
      .err_valid       ({err_valid1, err_valid}),
      .err_code        ({err_code1, err_code}),
      .err_channel     ({err_channel1, err_channel}),
      .err_resp        ({err_resp1, err_resp}),
      .err_addr        ({err_addr1, err_addr}),
      .ch_cmd_valid    (ch_cmd_valid),
      .ch_cmd_channel  (ch_cmd_channel),
      .ch_cmd_base     (ch_cmd_base),
      .ch_cmd_row_bytes(ch_cmd_row_bytes),
      .ch_cmd_rows     (ch_cmd_rows),
      .ch_cmd_stride   (ch_cmd_stride),
      .ch_cmd_target   (ch_cmd_target),
      .ch_busy         (ch_busy),
      .dma_abort       (dma_abort),
      .dma_clear       (dma_clear),
      .dma_count_clear (dma_count_clear),
      .dma_copy        (dma_copy),
      .dma_drained     (dma_drained),
      .dma_err_valid   (dma_err_valid),
      .dma_err_channel (dma_err_channel),
      .dma_err_addr    (dma_err_addr),
      .dma_err_resp    (dma_err_resp),
      .dma_rd_bytes    (dma_rd_bytes),
      .dma_wr_bytes    (dma_wr_bytes),
      .dma_attr        (dma_attr),
      .pcfg            (pcfg),
      .pass_start      (pass_start),
      .dp_clear        (dp_clear),
      .route_rd0_pyr   (route_rd0_pyr),
      .route_g_mem     (route_g_mem),
      .iter_acc_sum    (iter_acc_sum),
      .iter_acc_valid  (iter_acc_valid),
      .warp_clamped    (warp_clamped)
  );

  always #5 clk = ~clk;

  int passed;
  int failed;

  // Scenario counts, so that a quiet run cannot pass unnoticed
  int seen_seq_start;
  int seen_early;
  int seen_deadline;
  int seen_deadline_no_flow;
  int seen_abort;
  int seen_axi;
  int seen_axi_in_abort;
  int seen_codes;
  int seen_cap_one;
  int seen_cap_one_early;
  int seen_swapped;
  int seen_zero;
  int seen_measured;
  int seen_stripe_pass;
  int seen_narrow_last;
  int seen_du2_read;
  int seen_spad_cmd;
  int seen_spad_no_fit;
  int seen_stripe_early_first;
  int seen_stripe_cap_one;
  int seen_stripe_zero;
  int seen_stripe_dl_grad;
  int seen_stripe_dl_between;
  int seen_stripe_abort;
  int seen_stripe_axi;
  int seen_desc_error;
  int seen_split_solve;
  int seen_split_joined;
  int seen_unsplit_iter;
  int seen_unsplit_stripe;
  int seen_split_stripe;
  int seen_nominal;
  int seen_grad_nominal;
  int seen_solve0_nominal;
  int seen_stripes_nominal;
  int seen_end_after_pyr;
  int seen_end_after_grad;
  int seen_pair_limit;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Fail a hung test
  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d]: %s", cycle, what);
    end
  endfunction

  // ------------------------------------------------------------------
  // Layout formulas
  // ------------------------------------------------------------------

  // Keep every function that reads no module variable out of line. Verilator
  // would otherwise copy it into each call site, which makes the C++ of a build
  // about ten times larger and its compile about four times longer.
  function automatic longint roundup32(input longint value);
    /*verilator no_inline_task*/
    return ((value + 31) / 32) * 32;
  endfunction

  function automatic longint level_w(input job_t job, input int level);
    /*verilator no_inline_task*/
    longint w = job.width;
    for (int i = 0; i < level; i++) w = (w + 1) / 2;
    return w;
  endfunction

  function automatic longint level_h(input job_t job, input int level);
    /*verilator no_inline_task*/
    longint h = job.height;
    for (int i = 0; i < level; i++) h = (h + 1) / 2;
    return h;
  endfunction

  function automatic longint luma_stride(input job_t job, input int level);
    /*verilator no_inline_task*/
    return roundup32(2 * level_w(job, level));
  endfunction

  function automatic longint flow_stride(input job_t job, input int level);
    /*verilator no_inline_task*/
    return roundup32(4 * level_w(job, level));
  endfunction

  function automatic longint grad_stride(input job_t job, input int level);
    /*verilator no_inline_task*/
    return roundup32(8 * level_w(job, level));
  endfunction

  function automatic longint pyr_offset(input job_t job, input int level);
    /*verilator no_inline_task*/
    longint offset = 0;
    for (int l = 1; l < level; l++) offset += luma_stride(job, l) * level_h(job, l);
    return offset;
  endfunction

  function automatic longint work_grad_offset(input job_t job, input int level);
    /*verilator no_inline_task*/
    longint offset = 0;
    for (int l = 1; l < level; l++) begin
      offset += level_h(job, l) * (grad_stride(job, l) + 2 * flow_stride(job, l));
    end
    return offset;
  endfunction

  function automatic longint work_du_offset(input job_t job, input int level);
    /*verilator no_inline_task*/
    return work_grad_offset(job, level) + level_h(job, level) * grad_stride(job, level);
  endfunction

  function automatic longint work_du2_offset(input job_t job, input int level);
    /*verilator no_inline_task*/
    return work_du_offset(job, level) + level_h(job, level) * flow_stride(job, level);
  endfunction

  // Scratchpad places, sized as if the job had four levels
  function automatic longint spad_grad_offset(input job_t job, input int level);
    /*verilator no_inline_task*/
    longint offset = 0;
    for (int l = 4; l > level; l--) begin
      offset += level_h(job, l) * (grad_stride(job, l) + flow_stride(job, l));
    end
    return offset;
  endfunction

  function automatic longint spad_du_offset(input job_t job, input int level);
    /*verilator no_inline_task*/
    return spad_grad_offset(job, level) + level_h(job, level) * grad_stride(job, level);
  endfunction

  function automatic bit spad_fits(input job_t job);
    /*verilator no_inline_task*/
    return SPAD_EN != 0 &&
        spad_du_offset(job, 3) + level_h(job, 3) * flow_stride(job, 3) <= longint'(SPAD_KIB) * 1024;
  endfunction

  function automatic bit in_spad(input job_t job, input int level);
    /*verilator no_inline_task*/
    return spad_fits(job) && level >= 3;
  endfunction

  // Plane places as target, base and stride
  typedef struct {
    bit        spad;
    bit [31:0] base;
    bit [31:0] stride;
  } place_t;

  function automatic place_t grad_place(input job_t job, input int level);
    /*verilator no_inline_task*/
    place_t pl;
    pl.spad = in_spad(job, level);
    pl.base =
        32'(pl.spad ? spad_grad_offset(job, level) : job.work_base + work_grad_offset(job, level));
    pl.stride = 32'(grad_stride(job, level));
    return pl;
  endfunction

  function automatic place_t du_place(input job_t job, input int level);
    /*verilator no_inline_task*/
    place_t pl;
    pl.spad = in_spad(job, level);
    pl.base =
        32'(pl.spad ? spad_du_offset(job, level) : job.work_base + work_du_offset(job, level));
    pl.stride = 32'(flow_stride(job, level));
    return pl;
  endfunction

  function automatic place_t du2_place(input job_t job, input int level);
    /*verilator no_inline_task*/
    place_t pl;
    pl.spad   = 1'b0;
    pl.base   = 32'(job.work_base + work_du2_offset(job, level));
    pl.stride = 32'(flow_stride(job, level));
    return pl;
  endfunction

  // ------------------------------------------------------------------
  // Stripe plan
  // ------------------------------------------------------------------

  function automatic bit striped(input job_t job, input int level);
    /*verilator no_inline_task*/
    return level >= 1 && level_w(job, level) > STRIPE_W;
  endfunction

  function automatic int stripe_count(input job_t job, input int level);
    /*verilator no_inline_task*/
    longint w = level_w(job, level);
    return int'((w + CORE - 1) / CORE);
  endfunction

  // Core columns lo..hi-1 and read columns read_lo..read_hi-1 of stripe s
  function automatic void stripe_window(input job_t job, input int level, input int s,
                                        output int lo, output int hi, output int read_lo,
                                        output int read_hi);
    /*verilator no_inline_task*/
    int w = int'(level_w(job, level));
    lo = s * CORE;
    hi = (lo + CORE < w) ? lo + CORE : w;
    read_lo = (lo - STAGES > 0) ? lo - STAGES : 0;
    read_hi = (hi + STAGES < w) ? hi + STAGES : w;
  endfunction

  // ------------------------------------------------------------------
  // Column division between two chains
  // ------------------------------------------------------------------

  typedef struct {
    bit split;
    int cut;      // from the first read column
    int width;    // read width
    int first;    // first read column of the level
    int core_lo;  // pass-local core columns
    int core_hi;
  } division_t;

  // Window of a pass and its cut at half the read width, rounded up to whole
  // beats of eight columns. Both chains must keep a core column.
  function automatic division_t division(input job_t job, input int kind, input int level,
                                         input int s);
    /*verilator no_inline_task*/
    division_t d;
    int lo, hi, read_lo, read_hi;
    int near_hi, far_lo;
    d.first = 0;
    d.width = int'(level_w(job, level));
    d.core_lo = 0;
    d.core_hi = d.width - 1;
    if (kind == K_SOLVE && striped(job, level)) begin
      stripe_window(job, level, s, lo, hi, read_lo, read_hi);
      d.first = read_lo;
      d.width = read_hi - read_lo;
      d.core_lo = lo - read_lo;
      d.core_hi = hi - 1 - read_lo;
    end
    d.cut = ((d.width + 1) / 2 + 7) / 8 * 8;
    near_hi = (d.core_hi < d.cut - 1) ? d.core_hi : d.cut - 1;
    far_lo = (d.core_lo > d.cut) ? d.core_lo : d.cut;
    d.split = (CHAINS == 2) && (kind inside {K_SOLVE0, K_SOLVE, K_FINAL}) && d.width > 8 &&
        d.core_lo <= near_hi && far_lo <= d.core_hi;
    return d;
  endfunction

  // Wider of the two column ranges the chains are fed, or the read width
  function automatic int wider_range(input division_t d);
    /*verilator no_inline_task*/
    int near_end, far_begin;
    if (!d.split) return d.width;
    near_end = (d.cut + STAGES < d.width) ? d.cut + STAGES : d.width;
    far_begin = (d.cut - STAGES > 0) ? d.cut - STAGES : 0;
    return (near_end > d.width - far_begin) ? near_end : d.width - far_begin;
  endfunction

  // Two-chain length of one pure SOLVE window, without the fixed 1024
  function automatic longint pair_term(input division_t d, input longint h);
    /*verilator no_inline_task*/
    longint wm, beats, rows, reads;
    wm = wider_range(d);
    beats = (d.width + 7) / 8 + (d.width + 3) / 4;
    rows = wm * h + 64 * h;
    reads = (10 * beats * h + 6) / 7;
    return ((rows > reads) ? rows : reads) + STAGES * (wm + 21);
  endfunction

  // ------------------------------------------------------------------
  // Expected channel commands of a pass
  // ------------------------------------------------------------------

  function automatic cmd_t make_cmd(input int channel, input bit [31:0] base, input int row_bytes,
                                    input int rows, input bit [31:0] stride);
    /*verilator no_inline_task*/
    cmd_t c;
    c.channel = channel;
    c.base = base;
    c.row_bytes = row_bytes;
    c.rows = rows;
    c.stride = stride;
    c.target = 1'b0;
    return c;
  endfunction

  function automatic cmd_t place_cmd(input int channel, input place_t pl,
                                     input longint column_bytes, input int row_bytes,
                                     input int rows);
    /*verilator no_inline_task*/
    cmd_t c;
    c = make_cmd(channel, 32'(pl.base + column_bytes), row_bytes, rows, pl.stride);
    c.target = pl.spad;
    return c;
  endfunction

  // Stripe s of SOLVE pass number n (from 1) at a striped level, or for PROP
  // the number of SOLVE passes run before it
  function automatic void expected_cmds(input job_t job, input int kind, input int level,
                                        input int s, input int n, ref cmd_t cmds[$]);
    /*verilator no_inline_task*/
    longint w, wa;
    int h, ha;
    bit coarsest, out_level, writes_flow, warps, stripe;
    int lo, hi, read_lo, read_hi;
    place_t du_read, du_write;
    cmds.delete();
    if (kind == K_PYR) begin
      cmds.push_back(make_cmd(0, job.in_base, 2 * job.width, job.height, job.in_stride));
      for (int l = 1; l <= job.levels; l++) begin
        cmds.push_back(make_cmd(
                       6 + l - 1,
                       job.pyr_base + pyr_offset(
                           job, l
                       ),
                       2 * level_w(
                           job, l
                       ),
                       level_h(
                           job, l
                       ),
                       luma_stride(
                           job, l)
                       ));
      end
      return;
    end
    w = level_w(job, level);
    h = level_h(job, level);
    wa = level_w(job, level + 1);
    ha = level_h(job, level + 1);
    coarsest = (level == job.levels);
    out_level = (level == 1);
    writes_flow = (kind == K_FINAL || kind == K_PROP || kind == K_ZERO);
    warps = (kind == K_SOLVE0 || kind == K_GRAD);
    stripe = (kind == K_SOLVE) && striped(job, level);

    // Odd SOLVE passes write du and even ones the second plane
    du_read = du_place(job, level);
    du_write = du_place(job, level);
    if (striped(job, level)) begin
      if (kind == K_SOLVE && n % 2 == 0) du_write = du2_place(job, level);
      if (kind == K_SOLVE && n % 2 == 1) du_read = du2_place(job, level);
      if (kind == K_PROP && n % 2 == 0) du_read = du2_place(job, level);
    end
    lo = 0;
    hi = int'(w);
    read_lo = 0;
    read_hi = int'(w);
    if (stripe) stripe_window(job, level, s, lo, hi, read_lo, read_hi);

    if (warps) begin
      cmds.push_back(make_cmd(
                     0, job.prev_base + pyr_offset(job, level), 2 * w, h, luma_stride(job, level)));
      cmds.push_back(make_cmd(
                     1, job.pyr_base + pyr_offset(job, level), 2 * w, h, luma_stride(job, level)));
      if (job.tri_mode) begin
        cmds.push_back(make_cmd(
                       2, job.prev2_base + pyr_offset(job, level), 2 * w, h, luma_stride(job, level)
                       ));
      end
    end
    if ((warps || writes_flow) && !coarsest) begin
      cmds.push_back(place_cmd(3, du_place(job, level + 1), 0, 4 * wa, ha));
    end
    if ((kind == K_SOLVE && !(stripe && n == 1)) || kind == K_FINAL || kind == K_PROP) begin
      cmds.push_back(place_cmd(4, du_read, 4 * read_lo, 4 * (read_hi - read_lo), h));
    end
    if (kind == K_SOLVE || kind == K_FINAL || (kind == K_PROP && out_level)) begin
      cmds.push_back(place_cmd(5, grad_place(job, level), 8 * read_lo, 8 * (read_hi - read_lo), h));
    end
    if (warps) begin
      cmds.push_back(place_cmd(6, grad_place(job, level), 0, 8 * w, h));
    end
    if (kind == K_SOLVE && division(job, kind, level, s).split) begin
      // Chain 0's core columns on WR1 and chain 1's on WR4
      division_t d = division(job, kind, level, s);
      int near_hi = (d.core_hi < d.cut - 1) ? d.core_hi : d.cut - 1;
      int far_lo = (d.core_lo > d.cut) ? d.core_lo : d.cut;
      cmds.push_back(place_cmd(7, du_write, 4 * (d.first + d.core_lo),
                               4 * (near_hi - d.core_lo + 1), h));
      cmds.push_back(place_cmd(10, du_write, 4 * (d.first + far_lo), 4 * (d.core_hi - far_lo + 1),
                               h));
    end else if (kind == K_SOLVE0 || kind == K_SOLVE || (writes_flow && !out_level)) begin
      cmds.push_back(place_cmd(7, du_write, 4 * lo, 4 * (hi - lo), h));
    end
    if (writes_flow && out_level) begin
      cmds.push_back(make_cmd(8, job.flow_base, 4 * w, h, job.flow_stride));
      if (POST_EN != 0) cmds.push_back(make_cmd(9, job.conf_base, w, h, job.conf_stride));
    end
  endfunction

  function automatic bit [RTM_PCFG_W-1:0] expected_pcfg(input job_t job, input int kind,
                                                        input int level, input int s, input int n);
    /*verilator no_inline_task*/
    bit [RTM_PCFG_W-1:0] p;
    bit stripe;
    division_t d;
    int lo, hi, read_lo, read_hi;
    stripe = (kind == K_SOLVE) && striped(job, level);
    p = '0;
    p[2:0] = 3'(kind);
    p[5:3] = 3'(level);
    p[17:6] = 12'((kind == K_PYR) ? job.width : level_w(job, level));
    p[29:18] = 12'((kind == K_PYR) ? job.height : level_h(job, level));
    p[32:30] = 3'(job.levels);
    p[33] = job.tri_mode;
    p[34] = (kind != K_PYR) && (level == job.levels);
    p[35] = (level == 1);
    p[36] = (kind == K_SOLVE0) || (kind == K_GRAD) || (stripe && n == 1);
    p[37] = (kind == K_PROP) && (level == 1);
    p[46:38] = 9'(job.k0);
    p[54:47] = 8'(job.k1);
    p[62:55] = 8'(job.k2);
    p[78:63] = 16'(job.p0);
    p[94:79] = 16'(job.p1);
    p[110:95] = 16'(job.d1);
    p[126:111] = 16'(job.alpha2);
    p[142:127] = 16'(job.gain);
    if (stripe) begin
      stripe_window(job, level, s, lo, hi, read_lo, read_hi);
      p[17:6] = 12'(read_hi - read_lo);
      p[143] = 1'b1;
      p[155:144] = 12'(read_lo);
      p[167:156] = 12'(hi - lo);
      p[179:168] = 12'(lo - read_lo);
      p[191:180] = 12'(hi - 1 - read_lo);
    end
    d = division(job, kind, level, s);
    if (d.split) begin
      p[192] = 1'b1;
      p[204:193] = 12'(d.cut);
    end
    return p;
  endfunction

  // ------------------------------------------------------------------
  // Descriptor checks in priority order
  // ------------------------------------------------------------------

  function automatic int expected_check(input job_t job);
    /*verilator no_inline_task*/
    bit too_small;
    bit align;
    longint w1;
    if (job.width == 0 || job.height == 0 || job.width > 2 * LINE_W) return RTM_ERR_SIZE;
    if (CHAINS == 2 && !STRIPED_BUILD && level_w(job, 1) > PAIR_W) return RTM_ERR_SIZE;
    if (job.levels == 0 || job.levels > 4) return RTM_ERR_LEVELS;
    too_small = 1'b0;
    for (int l = 1; l <= job.levels; l++) begin
      if (level_w(job, l) < 4 || level_h(job, l) < 4) too_small = 1'b1;
    end
    if (too_small) return RTM_ERR_SIZE;
    w1 = level_w(job, 1);
    align = (job.in_base % 32 != 0) || (job.pyr_base % 32 != 0) || (job.prev_base % 32 != 0) ||
            (job.work_base % 32 != 0) || (job.flow_base % 32 != 0) ||
            (job.tri_mode && job.prev2_base % 32 != 0) ||
            (POST_EN != 0 && job.conf_base % 32 != 0) ||
            (job.in_stride % 32 != 0) || (job.flow_stride % 32 != 0) ||
            (POST_EN != 0 && job.conf_stride % 32 != 0) ||
            (longint'(job.in_stride) < 2 * job.width) ||
            (longint'(job.flow_stride) < 4 * w1) ||
            (POST_EN != 0 && longint'(job.conf_stride) < w1);
    if (align) return RTM_ERR_ALIGN;
    for (int l = 0; l < 4; l++) if (job.caps[l] > 512 / STAGES) return RTM_ERR_CAP;
    if (job.tri_mode && TRI_EN == 0) return RTM_ERR_MODE;
    if (job.k0 + 2 * job.k1 + 2 * job.k2 != 256 || job.p0 + 2 * job.p1 != 16384) begin
      return RTM_ERR_KERNEL;
    end
    if (job.alpha2 == 0) return RTM_ERR_ALPHA;
    return 0;
  endfunction

  function automatic bit [582:0] pack_desc(input job_t job);
    /*verilator no_inline_task*/
    bit [582:0] d;
    d = '0;
    d[31:0] = job.tag;
    d[33:32] = job.flags;
    d[65:34] = job.in_base;
    d[97:66] = job.in_stride;
    d[129:98] = job.pyr_base;
    d[161:130] = job.prev_base;
    d[193:162] = job.prev2_base;
    d[225:194] = job.work_base;
    d[257:226] = job.flow_base;
    d[289:258] = job.flow_stride;
    d[321:290] = job.conf_base;
    d[353:322] = job.conf_stride;
    d[365:354] = 12'(job.width);
    d[377:366] = 12'(job.height);
    d[380:378] = 3'(job.levels);
    d[381] = job.tri_mode;
    for (int l = 0; l < 4; l++) d[382+8*l+:8] = 8'(job.caps[l]);
    d[429:414] = 16'(job.thresh);
    d[461:430] = 32'(job.budget);
    d[477:462] = 16'(job.alpha2);
    d[486:478] = 9'(job.k0);
    d[494:487] = 8'(job.k1);
    d[502:495] = 8'(job.k2);
    d[518:503] = 16'(job.p0);
    d[534:519] = 16'(job.p1);
    d[550:535] = 16'(job.d1);
    d[566:551] = 16'(job.gain);
    d[582:567] = job.attr;
    return d;
  endfunction

  // ------------------------------------------------------------------
  // Pyramid record model
  // ------------------------------------------------------------------

  bit rec_valid[2];
  bit [31:0] rec_base[2];
  int rec_width[2];
  int rec_height[2];
  int rec_levels[2];

  function automatic void record_clear();
    rec_valid[0] = 1'b0;
    rec_valid[1] = 1'b0;
  endfunction

  // Entry 0 is the recent one, entry 1 the older one
  function automatic bit record_knows(input bit entry, input bit [31:0] base, input job_t job);
    return rec_valid[entry] && rec_base[entry] == base && rec_width[entry] == job.width &&
        rec_height[entry] == job.height && rec_levels[entry] >= job.levels;
  endfunction

  function automatic bit expected_seq_start(input job_t job);
    if (job.flags[0]) return 1'b1;
    if (job.flags[1]) return 1'b0;
    if (!record_knows(1'b0, job.prev_base, job)) return 1'b1;
    if (job.tri_mode && !record_knows(1'b1, job.prev2_base, job)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void record_push(input job_t job);
    rec_valid[1]  = job.tri_mode && rec_valid[0];
    rec_base[1]   = rec_base[0];
    rec_width[1]  = rec_width[0];
    rec_height[1] = rec_height[0];
    rec_levels[1] = rec_levels[0];
    rec_valid[0]  = 1'b1;
    rec_base[0]   = job.pyr_base;
    rec_width[0]  = job.width;
    rec_height[0] = job.height;
    rec_levels[0] = job.levels;
  endfunction

  // ------------------------------------------------------------------
  // DMA and datapath stubs
  // ------------------------------------------------------------------

  int busy_left[NCH];
  longint ch_bytes[NCH];
  bit stub_aborting;
  int drain_left;
  bit after_abort;
  int busy_min = 16;
  int busy_span = 32;
  int slow_solve;
  fault_t fault;
  int fault_pass;
  int fault_channel;
  int fault_delay;
  bit fault_done;
  longint last_idle;
  longint rd_total;
  longint wr_total;
  int cmd_errors;

  pass_t passes[$];
  cmd_t pass_cmds[$][$];
  cmd_t pending[$];
  int acc_delay;
  int current_kind;
  int pulse_abort;
  int pulse_dp_clear;
  int pulse_dma_clear;
  longint t_dma_abort;
  longint t_drained;
  longint t_dp_clear;
  longint t_dma_clear;
  longint t_take;
  longint t_acc;
  bit aborting_seen;
  bit [31:0] fault_addr;
  bit [1:0] fault_resp;
  longint t_record;
  job_t current_job;
  int stop_pattern;
  bit acc_zero;
  longint stripe_target;
  longint stripe_offered;
  bit aim_stripe;
  bit mid_stripe_started;

  // Passes and image copies of both contexts in launch order
  typedef struct {
    int    ctx;
    bit    copy;
    pass_t p;
    cmd_t  cmds[$];
  } xpass_t;

  xpass_t xpass[$];
  bit two_ctx_case = 1'b0;
  bit x_started = 1'b0;
  longint x_rd[2];
  longint x_wr[2];
  int x_errors;
  int x_fault_ctx = -1;
  bit copy_seen;

  // Traffic since the last count clear, and of the job since its take
  longint rd_pass;
  longint wr_pass;

  assign dma_rd_bytes = 32'(rd_pass);
  assign dma_wr_bytes = 32'(wr_pass);

  // Early-stop sum offered after an iterating pass
  function automatic longint acc_for(input int level, input int count, input int pattern);
    longint limit, boundary;
    limit = longint'(current_job.thresh) * level_w(current_job, level) *
        level_h(current_job, level);
    boundary = (limit + 31) / 32;
    case ((pattern + level * 3 + count) % 5)
      0: return (boundary > 0) ? boundary - 1 : 0;
      1: return boundary;
      2: return boundary + 1 + ($urandom % 1000);
      3: return 0;
      default: return 48'hFFFF_FFFF_FFFF;
    endcase
  endfunction

  // A behavioural model, so blocking updates of its bookkeeping are intended
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        ch_busy <= '0;
        dma_drained <= 1'b1;
        dma_err_valid <= 1'b0;
        stub_aborting <= 1'b0;
        after_abort <= 1'b0;
        iter_acc_valid <= 1'b0;
        rd_total <= 0;
        wr_total <= 0;
        rd_pass <= 0;
        wr_pass <= 0;
        for (int c = 0; c < NCH; c++) busy_left[c] <= 0;
      end else begin
        dma_err_valid <= 1'b0;


        // Take a command
        if (ch_cmd_valid) begin
          cmd_t c;
          int   length;
          c.channel = int'(ch_cmd_channel);
          c.base = ch_cmd_base;
          c.row_bytes = int'(ch_cmd_row_bytes);
          c.rows = int'(ch_cmd_rows);
          c.stride = ch_cmd_stride;
          c.target = ch_cmd_target;
          if (two_ctx_case) begin
            if (xpass.size() == 0 || xpass[$].ctx != int'(run_ctx)) x_errors++;
            else xpass[$].cmds.push_back(c);
          end else begin
            pending.push_back(c);
          end
          if (after_abort) cmd_errors++;
          if (c.channel < NCH) begin
            length = busy_min + ($urandom % busy_span);
            if (slow_solve != 0 && current_kind == K_SOLVE) length = slow_solve + ($urandom % 64);
            busy_left[c.channel] <= length;
            ch_busy[c.channel]   <= 1'b1;
            ch_bytes[c.channel] = longint'(c.row_bytes) * c.rows;
            if (two_ctx_case && x_fault_ctx == int'(run_ctx) && !dma_copy) begin
              fault_channel = c.channel;
              busy_left[c.channel] <= 1 << 30;
              fault_delay = 1 + ($urandom % 8);
              x_fault_ctx = -1;
            end
            if (!two_ctx_case && (fault == FAULT_AXI) && !fault_done && (aim_stripe ? mid_stripe(
                    passes[passes.size()-1]
                ) : passes.size() - 1 == fault_pass)) begin
              fault_channel = c.channel;
              busy_left[c.channel] <= 1 << 30;
              fault_delay = 1 + ($urandom % 8);
              fault_done  = 1'b1;
            end
          end
        end

        // Finish channels, summing the bytes of channels that end together
        begin
          longint fall_rd;
          longint fall_wr;
          fall_rd = 0;
          fall_wr = 0;
          for (int c = 0; c < NCH; c++) begin
            if (ch_busy[c] && !stub_aborting && busy_left[c] > 0) begin
              busy_left[c] <= busy_left[c] - 1;
              if (busy_left[c] == 1) begin
                ch_busy[c] <= 1'b0;
                if (c < 6) fall_rd += ch_bytes[c];
                else fall_wr += ch_bytes[c];
              end
            end
          end
          x_rd[run_ctx] += fall_rd;
          x_wr[run_ctx] += fall_wr;
          // Count bytes of the pass from its launch, and of the job from its take
          rd_total <= ((desc_valid && desc_ready) ? 0 : rd_total) + fall_rd;
          wr_total <= ((desc_valid && desc_ready) ? 0 : wr_total) + fall_wr;
          rd_pass  <= (dma_count_clear ? 0 : rd_pass) + fall_rd;
          wr_pass  <= (dma_count_clear ? 0 : wr_pass) + fall_wr;
        end
        if (ch_busy != 0) dma_drained <= 1'b0;

        // Raise the injected AXI error
        if (fault_delay > 0) begin
          fault_delay--;
          if (fault_delay == 0) begin
            dma_err_valid   <= 1'b1;
            dma_err_channel <= 4'(fault_channel);
            fault_addr = 32'h1000_0000 + $urandom % 4096;
            fault_resp = 2'd2 + 2'($urandom % 2);
            dma_err_addr <= fault_addr;
            dma_err_resp <= fault_resp;
          end
        end

        // Drain after an abort
        if (dma_abort) begin
          pulse_abort++;
          t_dma_abort   = cycle;
          aborting_seen = aborting;
          stub_aborting <= 1'b1;
          after_abort   <= 1'b1;
          drain_left = 3 + ($urandom % 20);
          if (fault == FAULT_AXI_IN_ABORT && !fault_done) begin
            fault_done = 1'b1;
            fault_delay = 1 + ($urandom % 2);
            fault_channel = 7;
          end
        end else if (stub_aborting) begin
          drain_left--;
          if (drain_left <= 0) begin
            stub_aborting <= 1'b0;
            ch_busy <= '0;
            for (int c = 0; c < NCH; c++) busy_left[c] <= 0;
            dma_drained <= 1'b1;
            t_drained = cycle;
          end
        end
        if (dma_clear) begin
          pulse_dma_clear++;
          t_dma_clear = cycle;
          after_abort <= 1'b0;
        end
        if (dp_clear) begin
          pulse_dp_clear++;
          t_dp_clear = cycle;
        end

        // Note the end of every pass
        if (ch_busy != 0 && (ch_busy & ~(ch_busy_falls())) == 0) begin
          last_idle = cycle;
          if (two_ctx_case && xpass.size() != 0 && !stub_aborting) begin
            xpass[$].p.t_end = cycle;
            xpass[$].p.completed = 1'b1;
            if (!xpass[$].copy && xpass[$].p.kind inside {K_SOLVE0, K_SOLVE, K_FINAL}) begin
              acc_delay = 1 + ($urandom % 6);
            end
          end
          if (!two_ctx_case && passes.size() != 0 && !stub_aborting) begin
            passes[passes.size()-1].t_end = cycle;
            passes[passes.size()-1].completed = 1'b1;
            if (passes[passes.size()-1].kind inside {K_SOLVE0, K_SOLVE, K_FINAL}) begin
              acc_delay = 1 + ($urandom % 6);
            end
          end
        end
        if (ch_busy == 0 && !stub_aborting) dma_drained <= 1'b1;
        if (dma_abort) dma_drained <= 1'b0;

        // Offer the early-stop sum
        if (acc_delay > 0) begin
          acc_delay--;
          if (acc_delay == 0 && two_ctx_case) begin
            // Small or large change sums, so that levels stop early or run to their cap
            xpass[$].p.acc_sum = ($urandom % 3 == 0) ? 0 : 48'hFFFF_FFFF;
            xpass[$].p.acc_given = 1'b1;
            iter_acc_sum <= 48'(xpass[$].p.acc_sum);
            t_acc = cycle;
            iter_acc_valid <= 1'b1;
          end
          if (acc_delay == 0 && !two_ctx_case && passes.size() != 0) begin
            pass_t p;
            p = passes[passes.size()-1];
            p.acc_sum = stub_acc(p);
            p.acc_given = 1'b1;
            passes[passes.size()-1] = p;
            iter_acc_sum <= 48'(p.acc_sum);
            t_acc = cycle;
            iter_acc_valid <= 1'b1;
          end
        end

        // Open a pass, or an image copy of a context
        if (two_ctx_case && (pass_start || (dma_copy && !copy_seen))) begin
          xpass_t x;
          x.ctx = int'(run_ctx);
          x.copy = !pass_start;
          x.p.kind = pass_start ? int'(pcfg[2:0]) : 7;
          x.p.level = int'(pcfg[5:3]);
          x.p.pcfg = pcfg;
          x.p.rd0_pyr = route_rd0_pyr;
          x.p.g_mem = route_g_mem;
          x.p.t_start = cycle;
          x.p.t_end = 0;
          x.p.completed = 1'b0;
          x.p.acc_sum = 0;
          x.p.acc_given = 1'b0;
          x.p.clamped = int'($urandom % 5000);
          x.cmds.delete();
          if (pass_start) warp_clamped <= 32'(x.p.clamped);
          xpass.push_back(x);
          iter_acc_valid <= 1'b0;
          acc_delay = 0;
        end
        copy_seen = dma_copy;
        if (!two_ctx_case && pass_start) begin
          pass_t p;
          if (!busy) cmd_errors++;
          if (passes.size() != 0) pass_cmds.push_back(pending);
          else if (pending.size() != 0) cmd_errors++;
          pending.delete();
          p.kind = int'(pcfg[2:0]);
          p.level = int'(pcfg[5:3]);
          p.pcfg = pcfg;
          p.rd0_pyr = route_rd0_pyr;
          p.g_mem = route_g_mem;
          p.t_start = cycle;
          p.t_end = 0;
          p.completed = 1'b0;
          p.acc_sum = 0;
          p.acc_given = 1'b0;
          p.clamped = int'($urandom % 5000);
          warp_clamped <= 32'(p.clamped);
          current_kind = p.kind;
          if (mid_stripe(p)) mid_stripe_started = 1'b1;
          passes.push_back(p);
          iter_acc_valid <= 1'b0;
          acc_delay = 0;
        end
      end
    end

  // A stripe other than the first of its pass
  function automatic bit mid_stripe(input pass_t p);
    /*verilator no_inline_task*/
    return p.pcfg[143] && (p.pcfg[155:144] + p.pcfg[179:168]) != 0;
  endfunction

  // Change sum of one pass, or of one stripe. The stripes of a pass share
  // the pass sum, so that it can sit exactly on the early-stop boundary, and
  // the largest value is given to every stripe, so that the sum needs more
  // than 48 bits.
  function automatic longint stub_acc(input pass_t p);
    longint part;
    longint last_col;
    if (!p.pcfg[143])
      return acc_zero ? 0 : acc_for(p.level, passes_at_level(p.level), stop_pattern);
    if (p.pcfg[155:144] + p.pcfg[179:168] == 0) begin
      stripe_target  = acc_zero ? 0 : acc_for(p.level, passes_at_level(p.level), stop_pattern);
      stripe_offered = 0;
    end
    if (stripe_target == 48'hFFFF_FFFF_FFFF) return stripe_target;
    last_col = longint'(p.pcfg[155:144]) + longint'(p.pcfg[191:180]);
    if (last_col == level_w(current_job, p.level) - 1) return stripe_target - stripe_offered;
    part = longint'($urandom % 64);
    if (part > stripe_target - stripe_offered) part = stripe_target - stripe_offered;
    stripe_offered += part;
    return part;
  endfunction

  // Channels whose last busy cycle is this one
  function automatic bit [10:0] ch_busy_falls();
    bit [10:0] f;
    for (int c = 0; c < NCH; c++) f[c] = ch_busy[c] && !stub_aborting && busy_left[c] == 1;
    return f;
  endfunction

  // Counted passes of a level in the passes seen so far
  function automatic int passes_at_level(input int level);
    int n = 0;
    foreach (passes[i]) begin
      if (passes[i].level == level && passes[i].kind inside {K_SOLVE0, K_SOLVE, K_FINAL}) n++;
    end
    return n;
  endfunction

  // ------------------------------------------------------------------
  // Pass sequence checker
  // ------------------------------------------------------------------

  typedef struct {
    int     level;
    int     count;
    bit     writeout;
    int     early;
    int     counts[4];
    bit     deadline;
    int     dl_level;
    int     dl_pass;
    bit     no_flow;
    int     next_kind;  // -1 ends the job
    longint measured;
    int     clamped;
    int     stripe;
    longint acc_part;
    longint t_first;
  } sb_t;

  function automatic longint nominal(input job_t job, input int kind, input int level);
    /*verilator no_inline_task*/
    longint w, h, rows;
    w = level_w(job, level);
    h = level_h(job, level);
    rows = (h < 34) ? h : 34;
    // Every stripe of a SOLVE pass has its own fixed fill of 1024
    if (kind == K_SOLVE && CHAINS == 2) begin
      longint total = 0;
      int count = striped(job, level) ? stripe_count(job, level) : 1;
      for (int s = 0; s < count; s++) begin
        total += pair_term(division(job, kind, level, s), h) + 1024;
      end
      return total;
    end
    if (kind == K_SOLVE && striped(job, level)) begin
      longint total = 0;
      for (int s = 0; s < stripe_count(job, level); s++) begin
        int lo, hi, read_lo, read_hi, read_w;
        stripe_window(job, level, s, lo, hi, read_lo, read_hi);
        read_w = (hi > lo) ? read_hi - read_lo : 0;
        total += longint'(read_w) * h + 64 * h + STAGES * (read_w + 21) + 1024;
      end
      return total;
    end
    // SOLVE0 waits for the warp cache like GRAD and for two more rows of the
    // gradient delay, and a divided SOLVE0 starts chain 1 up to 21 cycles a
    // stage behind chain 0
    if (kind == K_SOLVE0) begin
      longint total;
      total = w * h + 64 * h + STAGES * (w + 21) + (rows + 2) * ((w + 1) / 2) + 1024;
      if (division(job, kind, level, 0).split) total += 21 * STAGES;
      return total;
    end
    if (kind inside {K_SOLVE, K_FINAL}) return w * h + 64 * h + STAGES * (w + 1 + 20) + 1024;
    // GRAD waits for the warp cache to hold min(H, 34) rows, loaded two pixels a clock
    if (kind == K_GRAD) return w * h + 64 * h + rows * ((w + 1) / 2) + 1024;
    return w * h + 64 * h + 1024;
  endfunction

  // Scratchpad image segments in beats: G and du of level l, and du of level l
  function automatic longint block_beats(input job_t job, input int level);
    /*verilator no_inline_task*/
    if (!spad_fits(job) || level < 3 || level > 4 || level > job.levels) return 0;
    return level_h(job, level) * (grad_stride(job, level) + flow_stride(job, level)) / 32;
  endfunction

  function automatic longint flow_beats(input job_t job, input int level);
    /*verilator no_inline_task*/
    if (!spad_fits(job) || level < 3 || level > 4 || level > job.levels) return 0;
    return level_h(job, level) * flow_stride(job, level) / 32;
  endfunction

  function automatic longint copy_length(input longint beats);
    /*verilator no_inline_task*/
    return (beats == 0) ? 0 : beats + beats / 2 + RTM_COPY_OVERHEAD;
  endfunction

  // Reserve of two copies of the image left by the planned pass and by each
  // pass of its write-out
  function automatic longint copy_reserve(input job_t job, input int kind, input int level);
    /*verilator no_inline_task*/
    longint total;
    bit continues = kind inside {K_SOLVE0, K_SOLVE, K_GRAD};
    bit has_rest = (kind == K_SOLVE0 || kind == K_SOLVE) ||
        (kind == K_GRAD && level != job.levels);
    if (continues) total = copy_length(block_beats(job, level) + flow_beats(job, level + 1));
    else total = (level > 1) ? copy_length(flow_beats(job, level)) : 0;
    if (continues && has_rest && level > 1) total += copy_length(flow_beats(job, level));
    if (!(kind == K_GRAD && level == job.levels)) begin
      for (int l = 2; l < level; l++) total += copy_length(flow_beats(job, l));
    end
    return 2 * total;
  endfunction

  // Planned-pass cost N + R, lower and upper bound
  function automatic void plan_cost(input job_t job, input sb_t st, output longint low,
                                    output longint high);
    longint n_low, n_high, rest;
    n_low  = nominal(job, st.next_kind, st.level);
    n_high = n_low;
    if (st.next_kind == K_SOLVE && st.measured >= 0) begin
      if (st.measured - MEASURE_SLACK > n_low) seen_measured++;
      if (st.measured - MEASURE_SLACK > n_low) n_low = st.measured - MEASURE_SLACK;
      if (st.measured + MEASURE_SLACK > n_high) n_high = st.measured + MEASURE_SLACK;
    end
    rest = 0;
    if (st.next_kind == K_SOLVE0 || st.next_kind == K_SOLVE) rest = nominal(job, K_PROP, st.level);
    if (st.next_kind == K_GRAD && st.level != job.levels) rest = nominal(job, K_ZERO, st.level);
    if (!(st.next_kind == K_GRAD && st.level == job.levels)) begin
      for (int l = 1; l < st.level; l++) rest += nominal(job, K_ZERO, l);
    end
    rest += copy_reserve(job, st.next_kind, st.level);
    low  = n_low + rest;
    high = n_high + rest;
  endfunction

  function automatic int level_start(input job_t job, input int level);
    /*verilator no_inline_task*/
    if (job.caps[level-1] == 0) return K_ZERO;
    return striped(job, level) ? K_GRAD : K_SOLVE0;
  endfunction

  // Advance the state over a completed pass
  function automatic sb_t after_pass(input job_t job, input sb_t st_in, input pass_t p,
                                     input bit seq_start);
    /*verilator no_inline_task*/
    sb_t st = st_in;
    int  cap;
    if (p.kind == K_PYR) begin
      if (seq_start) begin
        st.next_kind = -1;
        st.no_flow   = 1'b1;
      end else begin
        st.level = job.levels;
        st.count = 0;
        st.measured = -1;
        st.next_kind = level_start(job, st.level);
      end
      return st;
    end
    cap = job.caps[st.level-1];
    if (p.kind == K_GRAD) begin
      st.clamped += p.clamped;
      st.next_kind = K_SOLVE;
      return st;
    end

    // A striped SOLVE pass ends with its last stripe
    if (p.kind == K_SOLVE && striped(job, st.level)) begin
      longint limit;
      if (st.stripe == 0) begin
        st.t_first  = p.t_start;
        st.acc_part = 0;
      end
      st.acc_part += p.acc_sum;
      if (!p.acc_given) begin
        st.next_kind = -2;
        return st;
      end
      st.stripe++;
      if (st.stripe < stripe_count(job, st.level)) begin
        st.next_kind = K_SOLVE;
        return st;
      end
      st.stripe = 0;
      st.count++;
      st.counts[st.level-1] = st.count;
      st.measured = p.t_end - st.t_first;
      limit = longint'(job.thresh) * level_w(job, st.level) * level_h(job, st.level);
      if (st.acc_part * 32 < limit) begin
        st.early |= 1 << (st.level - 1);
        st.next_kind = K_PROP;
      end else if (st.count == cap) begin
        st.next_kind = K_PROP;
      end else begin
        st.next_kind = K_SOLVE;
      end
      return st;
    end

    if (p.kind inside {K_SOLVE0, K_SOLVE, K_FINAL}) begin
      st.count++;
      st.counts[st.level-1] = st.count;
    end
    if (p.kind == K_SOLVE0) st.clamped += p.clamped;
    if (p.kind == K_SOLVE) st.measured = p.t_end - p.t_start;
    if ((p.kind == K_SOLVE0 || p.kind == K_SOLVE) && !p.acc_given) begin
      st.next_kind = -2;
    end else if (p.kind == K_SOLVE0 || p.kind == K_SOLVE) begin
      longint limit;
      limit = longint'(job.thresh) * level_w(job, st.level) * level_h(job, st.level);
      if (p.acc_sum * 32 < limit) begin
        st.early |= 1 << (st.level - 1);
        st.next_kind = K_PROP;
      end else if (st.count == cap) begin
        st.next_kind = K_PROP;
      end else if (st.count + 1 == cap) begin
        st.next_kind = K_FINAL;
      end else begin
        st.next_kind = K_SOLVE;
      end
    end else if (st.level == 1) begin
      st.next_kind = -1;
    end else begin
      st.level--;
      st.count = 0;
      st.measured = -1;
      st.next_kind = st.writeout ? K_ZERO : level_start(job, st.level);
    end
    return st;
  endfunction

  typedef struct {
    sb_t st;
    int  index;
  } branch_t;

  function automatic bit pass_matches(input int i, input sb_t st);
    return passes[i].kind == st.next_kind && passes[i].level == (st.next_kind == K_PYR ? 0 : st.level);
  endfunction

  // Follow the observed passes, trying both outcomes of every deadline check
  function automatic bit walk(input job_t job, input sb_t start, input int first,
                              input bit seq_start, input bit truncated, output sb_t final_st);
    branch_t open[$];
    branch_t b;
    int count;
    count = passes.size();
    final_st = start;
    b.st = start;
    b.index = first;
    open.push_back(b);
    while (open.size() != 0) begin
      sb_t st;
      sb_t options  [$];
      int  i;
      bit  have_obs;
      bit may_launch, may_refuse;
      longint t_low, t_high, cost_low, cost_high;
      b = open.pop_front();
      st = b.st;
      i = b.index;
      have_obs = (i < count);
      if (st.next_kind == -1) begin
        if (!have_obs) begin
          final_st = st;
          return 1'b1;
        end
        continue;
      end
      if (st.next_kind == -2 || (!have_obs && truncated)) begin
        if (!have_obs && truncated) begin
          final_st = st;
          return 1'b1;
        end
        continue;
      end
      t_low = passes[i-1].t_end - t_take;
      t_high = (have_obs ? passes[i].t_start : t_record) - t_take;
      may_launch = 1'b1;
      may_refuse = 1'b0;
      if (!st.writeout && job.budget != 0 && st.stripe == 0) begin
        plan_cost(job, st, cost_low, cost_high);
        may_launch = (t_low + cost_low <= job.budget);
        may_refuse = (t_high + cost_high > job.budget);
      end
      if (may_launch) options.push_back(st);
      if (may_refuse) begin
        sb_t refused = st;
        refused.writeout = 1'b1;
        refused.deadline = 1'b1;
        refused.dl_level = st.level;
        refused.dl_pass  = st.count;
        if (st.count != 0) refused.next_kind = K_PROP;
        else if (st.level != job.levels) refused.next_kind = K_ZERO;
        else begin
          refused.next_kind = -1;
          refused.no_flow   = 1'b1;
        end
        if (refused.next_kind == -1) begin
          if (!have_obs) begin
            final_st = refused;
            return 1'b1;
          end
        end else begin
          options.push_back(refused);
        end
      end
      foreach (options[o]) begin
        if (!have_obs || !pass_matches(i, options[o])) continue;
        if (!passes[i].completed) begin
          if (truncated && i == count - 1) begin
            final_st = options[o];
            return 1'b1;
          end
          continue;
        end
        b.st = after_pass(job, options[o], passes[i], seq_start);
        b.index = i + 1;
        open.push_back(b);
      end
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------
  // Job driver and record checks
  // ------------------------------------------------------------------

  task automatic send_job(input job_t job);
    @(negedge clk);
    desc_valid <= 1'b1;
    desc_data  <= pack_desc(job);
    @(posedge clk);
    while (!desc_ready) @(posedge clk);
    t_take = cycle;
    #1;
    desc_valid <= 1'b0;
  endtask

  task automatic wait_record(output bit [287:0] record);
    int guard = 0;
    while (guard < JOB_TIMEOUT) begin
      @(negedge clk);
      cmpl_ready <= ($urandom % 4) != 0;
      @(posedge clk);
      if (cmpl_valid && cmpl_ready) break;
      guard++;
    end
    check(guard < JOB_TIMEOUT, "record arrives before the job timeout");
    record   = cmpl_data;
    t_record = cycle;
    #1;
    cmpl_ready <= 1'b0;
  endtask

  // Check each observed pass against its own kind and level
  function automatic void check_pass_details(input job_t job);
    cmd_t expected  [$];
    int   solve_done[5];
    int   stripe_at [5];
    solve_done = '{0, 0, 0, 0, 0};
    stripe_at  = '{0, 0, 0, 0, 0};
    for (int i = 0; i < passes.size(); i++) begin
      pass_t p = passes[i];
      cmd_t got[$];
      bit ok;
      int s, n;
      int lo, hi, read_lo, read_hi;
      got = (i < pass_cmds.size()) ? pass_cmds[i] : pending;
      read_lo = 0;
      read_hi = 0;

      // Place the pass in the stripe plan of its level
      s = 0;
      n = 0;
      if (p.level >= 1 && p.level <= 4 && striped(job, p.level)) begin
        if (p.kind == K_SOLVE) begin
          s = stripe_at[p.level];
          n = solve_done[p.level] + 1;
          stripe_at[p.level]++;
          if (stripe_at[p.level] == stripe_count(job, p.level)) begin
            stripe_at[p.level] = 0;
            solve_done[p.level]++;
          end
          stripe_window(job, p.level, s, lo, hi, read_lo, read_hi);
          seen_stripe_pass++;
          if (hi - lo < CORE && read_hi > read_lo) seen_narrow_last++;
          if (n >= 3 && n % 2 == 1) seen_du2_read++;
        end else begin
          n = solve_done[p.level];
          if (p.kind == K_PROP && n % 2 == 0) seen_du2_read++;
        end
      end
      check(p.pcfg == expected_pcfg(job, p.kind, p.level, s, n), $sformatf(
            "pass %0d kind %0d level %0d pcfg %h expected %h",
            i,
            p.kind,
            p.level,
            p.pcfg,
            expected_pcfg(
                job, p.kind, p.level, s, n
            )
            ));
      check(p.rd0_pyr == (p.kind == K_PYR) && p.g_mem == (p.kind != K_SOLVE0 && p.kind != K_GRAD),
            $sformatf("pass %0d routes", i));
      if (CHAINS == 2 && p.kind inside {K_SOLVE0, K_SOLVE, K_FINAL}) begin
        bit split = division(job, p.kind, p.level, s).split;
        if (split && p.kind == K_SOLVE) seen_split_solve++;
        if (split && p.kind != K_SOLVE) seen_split_joined++;
        if (!split) seen_unsplit_iter++;
        if (split && p.kind == K_SOLVE && striped(job, p.level)) seen_split_stripe++;
        if (!split && p.kind == K_SOLVE && striped(job, p.level)) seen_unsplit_stripe++;
      end
      foreach (got[g]) if (got[g].target) seen_spad_cmd++;
      if (!p.completed) continue;
      expected_cmds(job, p.kind, p.level, s, n, expected);
      ok = (got.size() == expected.size());
      foreach (expected[e]) begin
        bit found = 1'b0;
        foreach (got[g]) if (got[g] == expected[e]) found = 1'b1;
        if (!found) begin
          ok = 1'b0;
          $display(
              "  pass %0d kind %0d level %0d: missing ch %0d base %h rb %0d rows %0d st %0d t %0d",
              i, p.kind, p.level, expected[e].channel, expected[e].base, expected[e].row_bytes,
              expected[e].rows, expected[e].stride, expected[e].target);
        end
      end
      if (!ok) begin
        foreach (got[g]) begin
          $display("  got ch %0d base %h rb %0d rows %0d st %0d t %0d", got[g].channel,
                   got[g].base, got[g].row_bytes, got[g].rows, got[g].stride, got[g].target);
        end
      end
      check(ok, $sformatf("pass %0d kind %0d level %0d channel commands", i, p.kind, p.level));
    end
  endfunction

  int     jobs_run;
  // Record fields of the last job, for directed checks
  longint last_cycles;
  bit     last_deadline;
  bit     last_no_flow;


  // Hand every job to one runner process. Verilator inlines a task with
  // delays at each call, so a single call keeps the model small.
  job_t   request_job;
  fault_t request_fault;
  int     request_at;
  bit     request_pending = 1'b0;

  task automatic run_job(input job_t job, input fault_t job_fault, input int fault_at);
    request_job = job;
    request_fault = job_fault;
    request_at = fault_at;
    request_pending = 1'b1;
    wait (!request_pending);
  endtask

  initial
    forever begin
      wait (request_pending);
      run_job_body(request_job, request_fault, request_at);
      request_pending = 1'b0;
    end

  // Run one job and check everything it produced
  task automatic run_job_body(input job_t job, input fault_t job_fault, input int fault_at);
    bit [287:0] record;
    int expected_code;
    bit seq_start;
    sb_t st;
    sb_t final_st;
    bit truncated;
    bit ok;
    int outcome;
    int abort_at;
    current_job = job;
    passes.delete();
    pass_cmds.delete();
    pending.delete();
    fault = job_fault;
    fault_done = 1'b0;
    fault_delay = 0;
    pulse_abort = 0;
    pulse_dp_clear = 0;
    pulse_dma_clear = 0;
    t_dma_abort = 0;
    t_drained = 0;
    cmd_errors = 0;
    stop_pattern = int'($urandom % 5);
    mid_stripe_started = 1'b0;
    stripe_target = 0;
    stripe_offered = 0;
    expected_code = expected_check(job);
    seq_start = expected_seq_start(job);
    jobs_run++;
    $display(
        "job %0d: tag %h %0dx%0d levels %0d tri %0d caps %0d/%0d/%0d/%0d thresh %0d budget %0d fault %s",
        jobs_run, job.tag, job.width, job.height, job.levels, job.tri_mode, job.caps[0],
        job.caps[1], job.caps[2], job.caps[3], job.thresh, job.budget, job_fault.name());
    if (job_fault == FAULT_AXI) begin
      fault_pass = fault_at;
      fault_channel = 0;
    end

    fork
      send_job(job);
      begin
        if (job_fault == FAULT_ABORT || job_fault == FAULT_AXI_IN_ABORT) begin
          abort_at = fault_at;
          @(posedge clk);
          while (!(desc_valid && desc_ready)) @(posedge clk);
          if (aim_stripe) begin
            // Wait for a stripe after the first of its pass, then for a few
            // clocks into it
            while (!mid_stripe_started && !cmpl_valid) @(negedge clk);
            repeat (abort_at % 8) @(negedge clk);
          end else begin
            repeat (abort_at) @(negedge clk);
          end
          // Keep clear of pass ends and early-stop sums, where counting the
          // pass is a matter of one clock either way
          while (cycle - last_idle < 6 || cycle - t_acc < 6) @(negedge clk);
          if (!aim_stripe || mid_stripe_started) begin
            abort_cmd <= 1'b1;
            @(negedge clk);
            abort_cmd <= 1'b0;
          end
        end
      end
    join
    wait_record(record);
    last_cycles = longint'(record[127:96]);
    last_deadline = record[36];
    last_no_flow = record[35];
    if (passes.size() != 0) pass_cmds.push_back(pending);
    check(cmd_errors == 0, "commands only inside passes and never after an abort");

    outcome = int'(record[33:32]);
    check(record[31:0] == job.tag, "record tag");
    check(dma_attr == job.attr, "dma_attr follows the job");
    check_pass_details(job);

    if (expected_code != 0) seen_codes |= 1 << expected_code;
    if (expected_code != 0) begin
      // Refused descriptor
      check(passes.size() == 0, "no pass for a refused descriptor");
      check(outcome == RTM_OUT_ERROR && int'(record[63:56]) == expected_code, $sformatf(
            "record error code %0d expected %0d", record[63:56], expected_code));
      check(err_valid && int'(err_code) == expected_code && halted, "err outputs hold the code");
      check(err_channel == 4'd0 && err_resp == 2'd0 && err_addr == 32'd0, $sformatf(
            "descriptor error reports channel %0d resp %0d addr %h, expected zeros",
            err_channel,
            err_resp,
            err_addr
            ));
      seen_desc_error++;
      check(record[95:64] == 0 && record[223:192] == 0, "no passes counted");
      record_clear();
      return;
    end

    // Abort or AXI error truncate the sequence
    truncated = (pulse_abort != 0);
    if (truncated) begin
      check(aborting_seen == (job_fault == FAULT_ABORT || job_fault == FAULT_AXI_IN_ABORT),
            "aborting status during the drain");
      check(
          t_drained >= t_dma_abort && t_dp_clear > t_drained && t_dma_clear > t_drained &&
            t_record >= t_dma_clear && t_record >= t_dp_clear,
          "drain, then clears, then the record");
      check(pulse_abort == 1, "one dma_abort pulse");
    end

    st.level = 0;
    st.count = 0;
    st.writeout = 1'b0;
    st.early = 0;
    st.counts = '{0, 0, 0, 0};
    st.deadline = 1'b0;
    st.dl_level = 0;
    st.dl_pass = 0;
    st.no_flow = 1'b0;
    st.measured = -1;
    st.clamped = 0;
    st.stripe = 0;
    st.acc_part = 0;
    st.t_first = 0;
    st.next_kind = K_PYR;

    if (passes.size() == 0) begin
      ok = truncated;
      final_st = st;
    end else if (passes[0].kind != K_PYR || passes[0].level != 0) begin
      ok = 1'b0;
      final_st = st;
    end else if (!passes[0].completed) begin
      ok = truncated && passes.size() == 1;
      final_st = st;
    end else begin
      record_push(job);
      st = after_pass(job, st, passes[0], seq_start);
      ok = walk(job, st, 1, seq_start, truncated, final_st);
    end
    check(ok, $sformatf("pass sequence of %0d passes follows the rules", passes.size()));
    if (!ok) begin
      foreach (passes[i]) begin
        $display("  pass %0d kind %0d level %0d t %0d..%0d acc %0d", i, passes[i].kind,
                 passes[i].level, passes[i].t_start - t_take, passes[i].t_end - t_take,
                 passes[i].acc_sum);
      end
    end

    // Record fields
    if (job_fault == FAULT_ABORT || job_fault == FAULT_AXI_IN_ABORT) begin
      check(outcome == RTM_OUT_ABORTED || (!truncated && outcome == RTM_OUT_DONE), $sformatf(
            "record outcome %0d after abort", outcome));
    end else if (job_fault == FAULT_AXI && truncated) begin
      check(
          outcome == RTM_OUT_ERROR &&
            int'(record[63:56]) == ((fault_channel < 6) ? RTM_ERR_AXI_READ : RTM_ERR_AXI_WRITE),
          "record says AXI error");
    end else begin
      check(outcome == RTM_OUT_DONE && record[63:56] == 0, $sformatf(
            "record outcome %0d done", outcome));
    end
    if (job_fault == FAULT_ABORT || job_fault == FAULT_AXI_IN_ABORT) record_clear();
    if (truncated) begin
      record_clear();
      check(err_valid == (job_fault != FAULT_ABORT) && halted == err_valid,
            "error capture after the drain");
      if (job_fault != FAULT_ABORT) begin
        check(
            err_channel == 4'(fault_channel) && err_code ==
              ((fault_channel < 6) ? RTM_ERR_AXI_READ : RTM_ERR_AXI_WRITE) &&
              err_addr == fault_addr && err_resp == fault_resp,
            "err outputs hold the response");
      end
    end
    if (ok) begin
      check(record[34] == seq_start, "seq_start flag");
      check(record[35] == final_st.no_flow, $sformatf(
            "no_flow flag %0d expected %0d", record[35], final_st.no_flow));
      check(
          record[36] == final_st.deadline && int'(record[39:37]) == final_st.dl_level &&
            int'(record[55:48]) == final_st.dl_pass,
          $sformatf(
          "deadline fields %0d/%0d/%0d expected %0d/%0d/%0d",
          record[36],
          record[39:37],
          record[55:48],
          final_st.deadline,
          final_st.dl_level,
          final_st.dl_pass
          ));
      check(int'(record[47:40]) == final_st.early, $sformatf(
            "early flags %h expected %h", record[47:40], final_st.early));
      for (int l = 0; l < 4; l++) begin
        check(int'(record[64+8*l+:8]) == final_st.counts[l], $sformatf(
              "passes at level %0d: %0d expected %0d", l + 1, record[64+8*l+:8], final_st.counts[l]
              ));
      end
      check(int'(record[223:192]) == final_st.clamped, "clamped sum over SOLVE0 passes");
    end
    if (!truncated && passes.size() != 0) begin
      check(longint'(record[127:96]) == last_idle + 1 - t_take, $sformatf(
            "cycles %0d expected %0d", record[127:96], last_idle + 1 - t_take));
    end
    check(longint'(record[127:96]) <= t_record - t_take, "cycles end before the record");
    check(longint'(record[159:128]) == rd_total && longint'(record[191:160]) == wr_total,
          "record traffic counters");
    check(pulse_dp_clear >= 1, "dp_clear at job start");
    check(record[255:224] == 0 && record[287:256] == 0, $sformatf(
          "job alone reports %0d preemptions and %0d preempted cycles", record[255:224],
          record[287:256]));
    if (record[34]) seen_seq_start++;
    if (record[47:40] != 0) seen_early++;
    if (record[36]) seen_deadline++;
    if (record[36] && record[35]) seen_deadline_no_flow++;
    if (truncated && job_fault == FAULT_ABORT) seen_abort++;
    if (truncated && job_fault == FAULT_AXI) seen_axi++;
    if (truncated && job_fault == FAULT_AXI_IN_ABORT && err_valid) seen_axi_in_abort++;
    if (truncated && aim_stripe && mid_stripe_started && job_fault == FAULT_ABORT) begin
      seen_stripe_abort++;
    end
    if (truncated && aim_stripe && job_fault == FAULT_AXI) seen_stripe_axi++;
    if (record[36] && record[39:37] != 0 && striped(job, int'(record[39:37]))) begin
      if (record[55:48] == 0) begin
        bit grad_run = 1'b0;
        foreach (passes[i]) begin
          if (passes[i].kind == K_GRAD && passes[i].level == int'(record[39:37])) grad_run = 1'b1;
        end
        if (!grad_run) seen_stripe_dl_grad++;
      end else begin
        seen_stripe_dl_between++;
      end
    end
    if (SPAD_EN != 0 && job.levels >= 3 && !spad_fits(job) && !seq_start) seen_spad_no_fit++;
    if (!truncated && outcome == RTM_OUT_DONE && !record[36]) begin
      for (int l = 1; l <= job.levels; l++) begin
        if (!striped(job, l)) continue;
        if (job.caps[l-1] > 1 && record[40+l-1] && record[64+8*(l-1)+:8] == 1) begin
          seen_stripe_early_first++;
        end
      end
    end
    foreach (passes[i]) begin
      if (passes[i].level == 0 || !striped(job, passes[i].level)) continue;
      if (passes[i].kind == K_PROP && job.caps[passes[i].level-1] == 1) seen_stripe_cap_one++;
      if (passes[i].kind == K_ZERO && job.caps[passes[i].level-1] == 0) seen_stripe_zero++;
    end
    foreach (passes[i]) begin
      if (passes[i].kind == K_PROP && passes[i].level > 0 && job.caps[passes[i].level-1] == 1) begin
        seen_cap_one++;
      end
      if (passes[i].kind == K_ZERO) seen_zero++;
    end
    if (!truncated && outcome == RTM_OUT_DONE) begin
      for (int l = 0; l < 4; l++) begin
        if (l < job.levels && job.caps[l] == 1 && record[40+l]) seen_cap_one_early++;
      end
    end
    @(negedge clk);
    check(!busy && !aborting, "idle after the record");
  endtask

  // ------------------------------------------------------------------
  // Job generators
  // ------------------------------------------------------------------

  function automatic bit [31:0] aligned_address();
    /*verilator no_inline_task*/
    return {$urandom % 32'h4000_0000, 5'd0} & 32'hFFFF_FFE0;
  endfunction

  function automatic job_t base_job(input int width_span = 150, input int height_span = 110);
    /*verilator no_inline_task*/
    job_t job;
    int   max_levels;
    job.tag = $urandom;
    job.flags = 2'b10;
    job.width = 24 + int'($urandom % width_span);
    job.height = 24 + int'($urandom % height_span);
    max_levels = 0;
    for (int l = 1; l <= 4; l++) begin
      job.levels = l;
      if (level_w(job, l) >= 4 && level_h(job, l) >= 4) max_levels = l;
    end
    job.levels   = 1 + int'($urandom % max_levels);
    job.tri_mode = (TRI_EN != 0) && ($urandom % 2 == 0);
    for (int l = 0; l < 4; l++) begin
      int pick = int'($urandom % 8);
      case (pick)
        0: job.caps[l] = 0;
        1: job.caps[l] = 1;
        2: job.caps[l] = 512 / STAGES;
        default: job.caps[l] = 2 + int'($urandom % 4);
      endcase
    end
    job.thresh = ($urandom % 3 == 0) ? 0 : int'($urandom % 65536);
    job.budget = 0;
    job.in_base = aligned_address();
    job.in_stride = 32'(roundup32(2 * job.width) + 32 * ($urandom % 3));
    job.pyr_base = aligned_address();
    job.prev_base = aligned_address();
    job.prev2_base = aligned_address();
    job.work_base = aligned_address();
    job.flow_base = aligned_address();
    job.flow_stride = 32'(roundup32(4 * level_w(job, 1)) + 32 * ($urandom % 3));
    job.conf_base = aligned_address();
    job.conf_stride = 32'(roundup32(level_w(job, 1)) + 32 * ($urandom % 3));
    job.alpha2 = 1 + int'($urandom % 65535);
    job.k1 = int'($urandom % 64);
    job.k2 = int'($urandom % 64);
    job.k0 = 256 - 2 * job.k1 - 2 * job.k2;
    job.p1 = int'($urandom % 8192);
    job.p0 = 16384 - 2 * job.p1;
    job.d1 = int'($urandom % 65536);
    job.gain = int'($urandom % 65536);
    job.attr = 16'($urandom);
    return job;
  endfunction

  // Nominal cost of the whole job without early stop, for budget choices
  function automatic longint nominal_job(input job_t job);
    /*verilator no_inline_task*/
    longint total = 0;
    for (int l = job.levels; l >= 1; l--) begin
      if (job.caps[l-1] == 0) total += nominal(job, K_ZERO, l);
      else if (striped(job, l)) begin
        total += nominal(job, K_GRAD, l) + job.caps[l-1] * nominal(job, K_SOLVE, l) +
            nominal(job, K_PROP, l);
      end else if (job.caps[l-1] == 1) total += nominal(job, K_SOLVE0, l) + nominal(job, K_PROP, l);
      else total += job.caps[l-1] * nominal(job, K_SOLVE, l);
    end
    return total;
  endfunction

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task automatic do_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    record_clear();
  endtask

  task automatic clear_error();
    int guard = 0;
    // Check that a halted engine takes nothing
    @(negedge clk);
    desc_valid <= 1'b1;
    repeat (20) begin
      @(posedge clk);
      if (desc_ready) guard++;
    end
    check(guard == 0, "halted engine takes no descriptor");
    @(negedge clk);
    desc_valid <= 1'b0;
    err_clear_cmd <= 1'b1;
    @(negedge clk);
    err_clear_cmd <= 1'b0;
    @(negedge clk);
    check(!err_valid && !halted, "err_clear releases the engine");
  endtask

  // Level 1 exactly as wide as the pair takes, then one column wider. A
  // build that cannot stripe refuses the wider job with the size error.
  task automatic test_pair_limit();
    job_t job;
    int limit;
    $display("test: level 1 at the pair's width limit %0d and one past it", PAIR_W);
    limit = (PAIR_W < LINE_W) ? PAIR_W : LINE_W;
    for (int past = 0; past < 2; past++) begin
      for (int n = 0; n < 2; n++) begin
        job = base_job();
        job.width = 2 * (limit + past) - n;
        // Keep level 4 at least 4 rows high, so that every level count is legal
        job.height = 49 + int'($urandom % 40);
        job.levels = 1 + int'($urandom % 4);
        for (int l = 0; l < 4; l++) job.caps[l] = 1 + int'($urandom % 3);
        job.in_stride = 32'(roundup32(2 * job.width));
        job.flow_stride = 32'(roundup32(4 * level_w(job, 1)));
        job.conf_stride = 32'(roundup32(level_w(job, 1)));
        check(past == 1 || expected_check(job) == 0, "a job at the limit passes the checks");
        check(past == 0 || STRIPED_BUILD || expected_check(job) == RTM_ERR_SIZE,
              "a job past the limit is refused by size");
        run_job(job, FAULT_NONE, 0);
        if (expected_check(job) != 0) clear_error();
        seen_pair_limit++;
      end
    end
  endtask

  task automatic test_flow_jobs(input int count);
    $display("test: flow jobs with previous pyramids declared valid");
    for (int n = 0; n < count; n++) run_job(base_job(), FAULT_NONE, 0);
  endtask

  task automatic test_validation();
    job_t job;
    $display("test: descriptor checks and their order");
    for (int code = 1; code <= 7; code++) begin
      for (int variant = 0; variant < 3; variant++) begin
        job = base_job();
        case (code)
          1: begin
            case (variant)
              0: job.width = 0;
              1: job.height = 0;
              default: job.width = 2 * LINE_W + 1 + int'($urandom % 100);
            endcase
            if (variant == 2) job.levels = 7;
          end
          2: begin
            job.levels = (variant == 0) ? 0 : 5 + variant;
            job.width  = 6;
          end
          3: begin
            case (variant)
              0: job.work_base[3] = 1'b1;
              1: job.flow_stride = 32'(4 * level_w(job, 1) - 32);
              default: job.in_stride = job.in_stride + 8;
            endcase
            job.caps[0] = 200;
          end
          4: begin
            job.caps[variant] = 512 / STAGES + 1 + variant;
            job.alpha2 = 0;
          end
          5: begin
            if (TRI_EN != 0) continue;
            job.tri_mode = 1'b1;
          end
          6: begin
            if (variant == 0) job.k0++;
            else job.p1++;
            job.alpha2 = 0;
          end
          default: job.alpha2 = 0;
        endcase
        if (code == 1 && variant == 0) job.levels = 0;
        run_job(job, FAULT_NONE, 0);
        clear_error();
      end
    end
    // Level sizes below four pixels
    job = base_job();
    job.width = 40;
    job.height = 20;
    job.levels = 3;
    run_job(job, FAULT_NONE, 0);
    clear_error();
  endtask

  task automatic test_sequence_start();
    job_t a, b, c, d;
    $display("test: sequence starts and the pyramid record");
    a = base_job();
    a.flags = 2'b00;
    a.tri_mode = 1'b0;
    a.levels = 2;
    run_job(a, FAULT_NONE, 0);
    b = a;
    b.tag = $urandom;
    b.prev_base = a.pyr_base;
    b.pyr_base = aligned_address();
    run_job(b, FAULT_NONE, 0);
    // Two-frame mode keeps only the newest pyramid
    c = b;
    c.tag = $urandom;
    c.prev_base = a.pyr_base;
    c.pyr_base = aligned_address();
    run_job(c, FAULT_NONE, 0);
    c = b;
    c.tag = $urandom;
    c.prev_base = b.pyr_base;
    c.pyr_base = aligned_address();
    c.flags = 2'b01;
    run_job(c, FAULT_NONE, 0);
    // Size change needs a new start
    d = c;
    d.tag = $urandom;
    d.prev_base = c.pyr_base;
    d.pyr_base = aligned_address();
    d.flags = 2'b00;
    d.height = c.height + 2;
    run_job(d, FAULT_NONE, 0);
    // Fewer levels match, more do not
    a = d;
    a.tag = $urandom;
    a.prev_base = d.pyr_base;
    a.pyr_base = aligned_address();
    a.levels = (d.levels > 1) ? d.levels - 1 : 1;
    run_job(a, FAULT_NONE, 0);
    b = a;
    b.tag = $urandom;
    b.prev_base = a.pyr_base;
    b.pyr_base = aligned_address();
    b.levels = a.levels + 1;
    run_job(b, FAULT_NONE, 0);
    // Three-frame mode needs two recorded pyramids
    if (TRI_EN != 0) begin
      c = b;
      c.tri_mode = 1'b1;
      for (int n = 0; n < 4; n++) begin
        c.tag = $urandom;
        c.prev2_base = c.prev_base;
        c.prev_base = c.pyr_base;
        c.pyr_base = aligned_address();
        run_job(c, FAULT_NONE, 0);
      end
      // Swapped previous bases need a new start
      d = c;
      d.tag = $urandom;
      d.prev_base = c.prev_base;
      d.prev2_base = c.pyr_base;
      d.pyr_base = aligned_address();
      check(expected_seq_start(d), "swapped bases are a sequence start in the record model");
      run_job(d, FAULT_NONE, 0);
      seen_swapped++;
      // In two-frame mode the older entry alone does not match
      a = d;
      a.tri_mode = 1'b0;
      a.tag = $urandom;
      a.prev_base = c.pyr_base;
      a.pyr_base = aligned_address();
      check(rec_valid[1] && rec_base[1] == c.pyr_base && expected_seq_start(a),
            "older entry only is a sequence start in the record model");
      run_job(a, FAULT_NONE, 0);
    end
    // Abort while idle clears the record
    c = b;
    c.tri_mode = 1'b0;
    c.tag = $urandom;
    c.prev_base = c.pyr_base;
    c.pyr_base = aligned_address();
    run_job(c, FAULT_NONE, 0);
    @(negedge clk);
    abort_cmd <= 1'b1;
    @(negedge clk);
    abort_cmd <= 1'b0;
    record_clear();
    c.tag = $urandom;
    c.prev_base = c.pyr_base;
    c.pyr_base = aligned_address();
    run_job(c, FAULT_NONE, 0);
    // An error clears the record
    d = c;
    d.tag = $urandom;
    d.alpha2 = 0;
    run_job(d, FAULT_NONE, 0);
    clear_error();
    c.tag = $urandom;
    c.prev_base = c.pyr_base;
    c.pyr_base = aligned_address();
    run_job(c, FAULT_NONE, 0);
    c.tag = $urandom;
    c.prev_base = c.pyr_base;
    c.pyr_base = aligned_address();
    run_job(c, FAULT_NONE, 0);
  endtask

  task automatic test_early_stop(input int count);
    job_t job;
    $display("test: early stop against the threshold");
    for (int n = 0; n < count; n++) begin
      job = base_job();
      job.thresh = 1 + int'($urandom % 65535);
      for (int l = 0; l < 4; l++) job.caps[l] = 2 + int'($urandom % 5);
      run_job(job, FAULT_NONE, 0);
    end
    // A cap of 1 with a zero change sum stops early after its only pass
    acc_zero = 1'b1;
    job = base_job();
    job.thresh = 1 + int'($urandom % 65535);
    job.caps = '{1, 1, 1, 1};
    run_job(job, FAULT_NONE, 0);
    acc_zero = 1'b0;
  endtask

  task automatic test_abort(input int count);
    job_t job;
    $display("test: abort during a job");
    for (int n = 0; n < count; n++) begin
      job = base_job();
      run_job(job, FAULT_ABORT, int'($urandom % 600));
    end
    job = base_job();
    run_job(job, FAULT_AXI_IN_ABORT, 40 + int'($urandom % 300));
    if (err_valid) clear_error();
  endtask

  task automatic test_axi_error(input int count);
    job_t job;
    $display("test: AXI error responses");
    for (int n = 0; n < count; n++) begin
      job = base_job();
      run_job(job, FAULT_AXI, int'($urandom % 3));
      if (err_valid) clear_error();
    end
  endtask

  task automatic test_deadline(input int count);
    job_t job;
    $display("test: deadline budgets");
    for (int n = 0; n < count; n++) begin
      // Every fourth job has slow SOLVE passes on a small frame, so the
      // measured length exceeds the nominal one
      slow_solve = (n % 4 == 3) ? 3000 : 0;
      job = (slow_solve != 0) ? base_job(24, 24) : base_job();
      if (slow_solve != 0) for (int l = 0; l < 4; l++) job.caps[l] = 4 + int'($urandom % 4);
      job.thresh = ($urandom % 2 == 0) ? 0 : job.thresh;
      job.budget = 1 + longint'($urandom % 32'(nominal_job(job) + 20000));
      if (slow_solve != 0) job.budget = 6000 + longint'($urandom % 24000);
      run_job(job, FAULT_NONE, 0);
    end
    slow_solve = 0;
  endtask

  // Largest input height of a 2 * LINE_W wide four-level job whose planes
  // of levels 3 and 4 fit the scratchpad
  function automatic int fitting_height();
    /*verilator no_inline_task*/
    job_t job;
    job = base_job();
    job.width = 2 * LINE_W;
    job.levels = 4;
    for (int h = 64; h < 4096; h += 8) begin
      job.height = h;
      if (!spad_fits(job)) return h - 8;
    end
    return 4088;
  endfunction

  task automatic test_scratchpad();
    job_t job;
    int   fit_h;
    $display("test: scratchpad placement of levels 3 and 4");
    fit_h = fitting_height();
    for (int levels = 4; levels >= 2; levels--) begin
      job = base_job();
      job.width = 2 * LINE_W;
      job.height = fit_h;
      job.levels = levels;
      job.flow_stride = 32'(roundup32(4 * level_w(job, 1)));
      job.in_stride = 32'(roundup32(2 * job.width));
      job.conf_stride = 32'(roundup32(level_w(job, 1)));
      for (int l = 0; l < 4; l++) job.caps[l] = 1 + int'($urandom % 4);
      job.thresh = 0;
      run_job(job, FAULT_NONE, 0);
    end
    // The next height up no longer fits, so every plane stays in the work buffer
    job.height = fit_h + 8;
    job.levels = 4;
    check(SPAD_EN == 0 || !spad_fits(job), "the next height does not fit in the testbench layout");
    run_job(job, FAULT_NONE, 0);
    // Caps of 0 and 1 read F from the scratchpad in ZERO and PROP passes
    job.height = fit_h;
    job.caps   = '{1, 0, 1, 2};
    run_job(job, FAULT_NONE, 0);
  endtask

  // A job whose level 1 is striped and ends in a narrow stripe, with
  // inputs up to 2 * LINE_W wide
  function automatic job_t striped_job(input int levels);
    /*verilator no_inline_task*/
    job_t job;
    int w1, cores;
    job = base_job();
    job.levels = levels;
    cores = (LINE_W - 1) / CORE;
    w1 = CORE * (1 + int'($urandom % cores)) + 1 + int'($urandom % (STAGES - 1));
    if (w1 > LINE_W) w1 = LINE_W;
    if (w1 <= STRIPE_W) w1 = STRIPE_W + 1;
    job.width = 2 * w1 - 1;
    job.height = 64 + int'($urandom % 96);
    job.in_stride = 32'(roundup32(2 * job.width));
    job.flow_stride = 32'(roundup32(4 * level_w(job, 1)) + 32 * ($urandom % 2));
    job.conf_stride = 32'(roundup32(level_w(job, 1)));
    job.thresh = 0;
    return job;
  endfunction

  task automatic test_stripes();
    job_t job;
    $display("test: stripe plans");
    for (int levels = 1; levels <= 4; levels++) begin
      for (int n = 0; n < 2; n++) begin
        job = striped_job(levels);
        for (int l = 0; l < 4; l++) job.caps[l] = 2 + int'($urandom % 3);
        run_job(job, FAULT_NONE, 0);
      end
    end
    // Widest input, where levels 2 and 3 also stripe
    job = striped_job(4);
    job.width = 2 * LINE_W - 17;
    job.in_stride = 32'(roundup32(2 * job.width));
    job.flow_stride = 32'(roundup32(4 * level_w(job, 1)));
    job.conf_stride = 32'(roundup32(level_w(job, 1)));
    job.caps = '{3, 2, 3, 1};
    run_job(job, FAULT_NONE, 0);
    // Caps of 0 and 1 at striped levels
    job = striped_job(2);
    job.caps = '{0, 1, 2, 2};
    run_job(job, FAULT_NONE, 0);
    job = striped_job(2);
    job.caps = '{1, 0, 2, 2};
    run_job(job, FAULT_NONE, 0);
    job = striped_job(1);
    job.caps = '{1, 3, 3, 3};
    job.thresh = 1 + int'($urandom % 65535);
    run_job(job, FAULT_NONE, 0);
  endtask

  task automatic test_stripe_early();
    job_t job;
    $display("test: early stop after the first striped SOLVE pass");
    acc_zero = 1'b1;
    for (int levels = 1; levels <= 3; levels++) begin
      job = striped_job(levels);
      for (int l = 0; l < 4; l++) job.caps[l] = 2 + int'($urandom % 3);
      job.thresh = 1 + int'($urandom % 65535);
      run_job(job, FAULT_NONE, 0);
    end
    acc_zero = 1'b0;
  endtask

  // Check cost of launching observed pass i, with nominal lengths only
  function automatic longint check_cost(input job_t job, input int i);
    sb_t st;
    longint low, high;
    st.level = passes[i].level;
    st.next_kind = passes[i].kind;
    st.measured = -1;
    plan_cost(job, st, low, high);
    return passes[i].t_start - t_take + ((low < high) ? low : high);
  endfunction

  // Run a job without budget and give a budget between the check costs of
  // observed passes i - 1 and i, which refuses pass i. Returns 0 when the
  // pass is missing or the window is too narrow.
  task automatic refusal_budget(input job_t job, input int kind, input int level,
                                input int occurrence, output longint budget);
    int found, index;
    longint cost_before, cost_at;
    budget = 0;
    job.budget = 0;
    run_job(job, FAULT_NONE, 0);
    found = 0;
    index = -1;
    foreach (passes[i]) begin
      if (index < 0 && passes[i].kind == kind && passes[i].level == level &&
          ++found
          == occurrence) begin
        index = i;
      end
    end
    check(index > 1, $sformatf("pass kind %0d level %0d seen in the run without budget", kind, level
          ));
    if (index <= 1) return;
    cost_before = 0;
    for (int i = 1; i < index; i++) begin
      if (check_cost(job, i) > cost_before) cost_before = check_cost(job, i);
    end
    cost_at = check_cost(job, index);
    check(cost_at > cost_before + 64, $sformatf(
          "budget window %0d..%0d is open", cost_before, cost_at));
    if (cost_at > cost_before + 64) budget = (cost_before + cost_at) / 2;
  endtask

  // Run a job again with the budget that refuses the given pass
  task automatic refuse_at(input job_t job, input int kind, input int level, input int occurrence);
    longint budget;
    refusal_budget(job, kind, level, occurrence, budget);
    if (budget == 0) return;
    job.tag = $urandom;
    job.budget = budget;
    run_job(job, FAULT_NONE, 0);
  endtask

  task automatic test_stripe_deadline();
    job_t job;
    $display("test: deadline at striped levels");
    // Refused before GRAD at the coarsest level, so no flow is written
    job = striped_job(1);
    job.caps = '{3, 3, 3, 3};
    job.budget = 1 + longint'($urandom % 64);
    run_job(job, FAULT_NONE, 0);
    // Refused before GRAD below an unstriped level. A cap of 0 above keeps
    // the check before GRAD clear of the one before it.
    job = striped_job(2);
    job.width = 2 * STRIPE_W + 1 + 2 * int'($urandom % (CORE / 2));
    job.in_stride = 32'(roundup32(2 * job.width));
    job.flow_stride = 32'(roundup32(4 * level_w(job, 1)));
    job.conf_stride = 32'(roundup32(level_w(job, 1)));
    job.caps = '{3, 0, 3, 3};
    refuse_at(job, K_GRAD, 1, 1);
    // Refused before the second SOLVE pass of a striped level, with slow stripes
    slow_solve = 600;
    job = striped_job(1);
    job.caps = '{4, 3, 3, 3};
    refuse_at(job, K_SOLVE, 1, stripe_count(job, 1) + 1);
    slow_solve = 0;
  endtask

  task automatic test_stripe_faults();
    job_t job;
    $display("test: abort and AXI error inside a stripe");
    aim_stripe = 1'b1;
    for (int n = 0; n < 3; n++) begin
      job = striped_job(1 + n);
      for (int l = 0; l < 4; l++) job.caps[l] = 2 + int'($urandom % 3);
      run_job(job, FAULT_ABORT, int'($urandom % 8));
    end
    for (int n = 0; n < 3; n++) begin
      job = striped_job(1 + n);
      for (int l = 0; l < 4; l++) job.caps[l] = 2 + int'($urandom % 3);
      run_job(job, FAULT_AXI, 0);
      if (err_valid) clear_error();
    end
    aim_stripe = 1'b0;
  endtask

  // A job of the given input size with strides that fit it
  function automatic job_t sized_job(input int width, input int height, input int levels);
    /*verilator no_inline_task*/
    job_t job;
    job = base_job();
    job.width = width;
    job.height = height;
    job.levels = levels;
    job.in_stride = 32'(roundup32(2 * job.width));
    job.flow_stride = 32'(roundup32(4 * level_w(job, 1)));
    job.conf_stride = 32'(roundup32(level_w(job, 1)));
    job.thresh = 0;
    return job;
  endfunction

  // Check every pass against a budget that never refuses, so that each
  // nominal length is compared, at sizes where SOLVE0 waits for the warp
  // cache and where SOLVE has several stripes
  task automatic test_nominal_lengths();
    job_t job;
    int sizes[$][4];
    int solve0_before, stripes_before;
    $display("test: nominal lengths of every pass, SOLVE0 and striped SOLVE");
    solve0_before = seen_solve0_nominal;
    stripes_before = seen_stripes_nominal;
    sizes = '{
        '{600, 100, 1, 3},
        '{480, 10, 1, 2},
        '{477, 9, 1, 2},
        '{480, 14, 2, 2},
        '{30, 80, 3, 2},
        '{2 * LINE_W, 140, 2, 2},
        '{2 * LINE_W - 3, 9, 1, 3}
    };
    foreach (sizes[i]) begin
      job = sized_job(sizes[i][0], sizes[i][1], sizes[i][2]);
      for (int l = 0; l < 4; l++) job.caps[l] = sizes[i][3];
      job.caps[0] = (sizes[i][2] == 2) ? 1 : job.caps[0];
      job.budget = 32'hFFFF_0000;
      if (expected_check(job) != 0) begin
        $display("test: %0d x %0d with %0d levels is not a legal job in this build, skipped",
                 job.width, job.height, job.levels);
        continue;
      end
      run_job(job, FAULT_NONE, 0);
    end
    for (int n = 0; n < 6; n++) begin
      job = (STRIPED_BUILD && n % 2 == 1) ? striped_job(1 + n % 3) : base_job();
      for (int l = 0; l < 4; l++) job.caps[l] = 1 + int'($urandom % 3);
      job.thresh = 0;
      job.budget = 32'hFFFF_0000;
      run_job(job, FAULT_NONE, 0);
    end
    check(seen_solve0_nominal > solve0_before, "SOLVE0 nominal lengths were compared");
    if (STRIPED_BUILD) begin
      check(seen_stripes_nominal > stripes_before,
            "nominal lengths of SOLVE passes of several stripes were compared");
    end
  endtask

  // Check CQ_CYCLES of a job that the deadline ends with nothing to write
  // against the last write response of the pass before the refused check,
  // within the 4 cycles of the interface chapter (section Completion queue)
  function automatic void check_end_cycles(input int kind);
    longint response, cycles;
    int last;
    last = passes.size() - 1;
    check(last >= 0 && passes[last].kind == kind && passes[last].completed &&
              last_deadline && last_no_flow,
          $sformatf("the job ends refused without flow after pass kind %0d", kind));
    if (last < 0) return;
    response = passes[last].t_end + 1 - t_take;
    cycles = last_cycles;
    check(cycles >= response - 4 && cycles <= response + 4, $sformatf(
          "CQ_CYCLES %0d of a job ended after pass kind %0d, its last write response at %0d",
          cycles, kind, response));
  endfunction

  task automatic test_deadline_end();
    job_t job;
    $display("test: deadline end without flow, CQ_CYCLES at the last write response");
    for (int n = 0; n < 8; n++) begin
      job = sized_job(14 + int'($urandom % 51), 14 + int'($urandom % 51), 1 + n % 2);
      job.caps = '{2, 2, 2, 2};
      job.budget = 1;
      run_job(job, FAULT_NONE, 0);
      check_end_cycles(K_PYR);
      seen_end_after_pyr++;
    end
    // Refused before the first SOLVE at a striped coarsest level, after GRAD
    if (STRIPED_BUILD) begin
      job = striped_job(1);
      job.caps = '{2, 2, 2, 2};
      refuse_at(job, K_SOLVE, 1, 1);
      check_end_cycles(K_GRAD);
      seen_end_after_grad++;
    end
  endtask

  // ------------------------------------------------------------------
  // Two contexts
  // ------------------------------------------------------------------

  typedef struct {
    job_t       job;
    longint     t_take;
    longint     t_record;
    longint     rd0;
    longint     wr0;
    longint     rd1;
    longint     wr1;
    bit [287:0] record;
    bit         done;
    int         outcome;
  } xjob_t;

  typedef struct {
    longint t;
    int     to;
    int     queued;
  } xswitch_t;

  typedef struct {
    longint t;
    int     ctx;
  } xabort_t;

  job_t xq0[$];
  job_t xq1[$];
  xjob_t xjobs0[$];
  xjob_t xjobs1[$];
  int xtakes[$];
  xswitch_t xswitches[$];
  xabort_t xaborts[$];
  int cq_count[2];
  bit cq_hold[2];
  bit x_prev_run;
  bit [7:0] x_prev_count;
  bit [1:0] x_high_ready_prev;
  bit [1:0] x_high_ready[$];
  int seen_x_spill;
  int seen_x_restore;
  int seen_x_spill_du;
  int seen_x_spill_kept_flow;
  int seen_x_no_spill;
  int seen_x_no_spill_striped;
  int seen_x_preempt;
  int seen_x_abort_preempted;
  int seen_x_abort_copy;
  int seen_x_halted_high;
  int seen_x_abort_boundary;
  int seen_x_batch;
  int seen_x_batch_abort;
  int seen_x_abort_giveup;
  int seen_x_equal_giveup;
  int seen_x_end_after_pyr;
  int seen_x_end_after_grad;

  // Offer the head of each queue while its completion queue has room
  initial
    forever begin
      @(negedge clk);
      if (two_ctx_case) begin
        desc_valid  <= (xq0.size() != 0) && (cq_count[0] < RTM_CQ_DEPTH);
        desc1_valid <= (xq1.size() != 0) && (cq_count[1] < RTM_CQ_DEPTH);
        desc_data   <= (xq0.size() != 0) ? pack_desc(xq0[0]) : '0;
        desc1_data  <= (xq1.size() != 0) ? pack_desc(xq1[0]) : '0;
        desc_count  <= {4'((xq1.size() > 8) ? 8 : xq1.size()), 4'((xq0.size() > 8) ? 8 : xq0.size())};
        cmpl_ready  <= (cq_count[0] < RTM_CQ_DEPTH);
        cmpl1_ready <= (cq_count[1] < RTM_CQ_DEPTH);
        if (!cq_hold[0] && cq_count[0] > 0 && $urandom % 3 == 0) cq_count[0]--;
        if (!cq_hold[1] && cq_count[1] > 0 && $urandom % 3 == 0) cq_count[1]--;
      end
    end

  // Note takes, records and switches of the engine
  initial
    forever begin
      @(posedge clk);
      if (two_ctx_case && rst_n) begin
        if (desc_valid && desc_ready) begin
          xjob_t j;
          j.job = xq0.pop_front();
          j.t_take = cycle;
          j.rd0 = x_rd[0];
          j.wr0 = x_wr[0];
          j.done = 1'b0;
          j.outcome = RTM_OUT_DONE;
          xjobs0.push_back(j);
          xtakes.push_back(0);
        end
        if (desc1_valid && desc1_ready) begin
          xjob_t j;
          j.job = xq1.pop_front();
          j.t_take = cycle;
          j.rd0 = x_rd[1];
          j.wr0 = x_wr[1];
          j.done = 1'b0;
          j.outcome = RTM_OUT_DONE;
          xjobs1.push_back(j);
          xtakes.push_back(1);
        end
        if (cmpl_valid && cmpl_ready) begin
          int i;
          xjob_t j;
          i = 0;
          while (i < xjobs0.size() && xjobs0[i].done) i++;
          if (i < xjobs0.size()) begin
            j = xjobs0[i];
            j.record = cmpl_data;
            j.t_record = cycle;
            j.rd1 = x_rd[0];
            j.wr1 = x_wr[0];
            j.done = 1'b1;
            xjobs0[i] = j;
          end else x_errors++;
          cq_count[0]++;
        end
        if (cmpl1_valid && cmpl1_ready) begin
          int i;
          xjob_t j;
          i = 0;
          while (i < xjobs1.size() && xjobs1[i].done) i++;
          if (i < xjobs1.size()) begin
            j = xjobs1[i];
            j.record = cmpl1_data;
            j.t_record = cycle;
            j.rd1 = x_rd[1];
            j.wr1 = x_wr[1];
            j.done = 1'b1;
            xjobs1[i] = j;
          end else x_errors++;
          cq_count[1]++;
        end
        if (run_ctx != x_prev_run) begin
          xswitch_t sw;
          sw.t = cycle;
          sw.to = int'(run_ctx);
          sw.queued = int'(run_ctx ? x_prev_count[7:4] : x_prev_count[3:0]);
          xswitches.push_back(sw);
        end
        if (abort_cmd) xaborts.push_back('{cycle, 0});
        if (abort1_cmd) xaborts.push_back('{cycle, 1});
        x_prev_run = run_ctx;
        x_prev_count = desc_count;
        x_high_ready_prev = {desc1_valid && !halted1, desc_valid && !halted};
      end
    end

  // Note which context had a descriptor ready at each pass end
  always @(posedge clk) begin
    if (two_ctx_case && xpass.size() > x_high_ready.size() && xpass[$].p.completed) begin
      x_high_ready.push_back(x_high_ready_prev);
    end
  end

  // Live segments of the image at a boundary before a pass at next_level: A(n)
  // once level n has run a pass, and B(n+1) while level n runs
  function automatic void live_image(input job_t job, input int last_level, input int next_level,
                                     output bit live_a, output bit live_b);
    /*verilator no_inline_task*/
    live_a = spad_fits(job) && (next_level == 3 || next_level == 4) && last_level == next_level;
    live_b = spad_fits(job) && (next_level == 2 || next_level == 3) && next_level + 1 <= job.levels;
  endfunction

  // Level of the next pass of context c's job from log entry i on, -1 if none
  function automatic int next_pass_level(input int c, input xjob_t j, input int i);
    for (int k = i; k < xpass.size(); k++) begin
      if (xpass[k].ctx == c && !xpass[k].copy && xpass[k].p.t_start <= j.t_record)
        return xpass[k].p.level;
    end
    return -1;
  endfunction

  // A done job that its deadline check ended with nothing to write
  function automatic bit ended_without_flow(input xjob_t j);
    return int'(j.record[33:32]) == RTM_OUT_DONE && j.record[36] && j.record[35];
  endfunction

  // Level of the pass that follows log entry i in the plan of the job: its
  // next pass in the log, or after its last pass the pass that its deadline
  // check refused at DL_LEVEL, since the boundary comes before that check.
  // -1 when the job ends with neither.
  function automatic int planned_level(input int c, input xjob_t j, input int i);
    int level = next_pass_level(c, j, i);
    if (level < 0 && ended_without_flow(j)) level = int'(j.record[39:37]);
    return level;
  endfunction

  // A preemption with no SPILL before a pass at `level` needs every live
  // plane saved, and its image is then restored like a spilled one
  function automatic void check_unspilled(input int c, input job_t job, input longint at,
                                          input int last_level, input int level,
                                          input int saved_level, inout bit saved_grad,
                                          inout bit saved_du, inout bit saved_flow,
                                          inout bit restore_due);
    bit live_a;
    bit live_b;
    if (level < 0 || restore_due) return;
    live_image(job, last_level, level, live_a, live_b);
    if (saved_level != level) {saved_grad, saved_du, saved_flow} = 3'b000;
    if (!live_a && !live_b) return;
    check((!live_a || (saved_grad && saved_du)) && (!live_b || saved_flow), $sformatf(
          "context %0d preempted at %0d before level %0d without a SPILL of planes not saved", c,
          at, level));
    seen_x_no_spill++;
    if (live_a && striped(job, level)) seen_x_no_spill_striped++;
    restore_due = 1'b1;
  endfunction

  // Expected commands of an image copy at a level: segment A whole or from
  // its du plane on, and segment B
  function automatic void expected_copy(input job_t job, input int level, input bit restore,
                                        input bit copy_a, input bit a_du, input bit copy_b,
                                        ref cmd_t cmds[$]);
    /*verilator no_inline_task*/
    cmd_t c;
    cmds.delete();
    if (copy_a) begin
      int row = int'(a_du ? flow_stride(job, level) :
                     grad_stride(job, level) + flow_stride(job, level));
      longint spad_at = a_du ? spad_du_offset(job, level) : spad_grad_offset(job, level);
      longint work_at = job.work_base + (a_du ? work_du_offset(job, level) :
                                                work_grad_offset(job, level));
      c = make_cmd(5, 32'(restore ? work_at : spad_at), row, int'(level_h(job, level)), 32'(row));
      c.target = !restore;
      cmds.push_back(c);
      c = make_cmd(6, 32'(restore ? spad_at : work_at), row, int'(level_h(job, level)), 32'(row));
      c.target = restore;
      cmds.push_back(c);
    end
    if (copy_b) begin
      int row = int'(flow_stride(job, level + 1));
      c = make_cmd(4, 32'(restore ? job.work_base + work_du_offset(job, level + 1) :
                          spad_du_offset(job, level + 1)), int'(row),
                   int'(level_h(job, level + 1)), 32'(row));
      c.target = !restore;
      cmds.push_back(c);
      c = make_cmd(7, 32'(restore ? spad_du_offset(job, level + 1) :
                          job.work_base + work_du_offset(job, level + 1)), int'(row),
                   int'(level_h(job, level + 1)), 32'(row));
      c.target = restore;
      cmds.push_back(c);
    end
  endfunction

  // Bytes that a list of commands moves
  function automatic longint cmd_bytes(input cmd_t cmds[$]);
    /*verilator no_inline_task*/
    longint total = 0;
    foreach (cmds[i]) total += longint'(cmds[i].row_bytes) * cmds[i].rows;
    return total;
  endfunction

  function automatic bit same_cmds(input cmd_t a[$], input cmd_t b[$]);
    /*verilator no_inline_task*/
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) begin
      bit found = 1'b0;
      foreach (b[j]) if (a[i] == b[j]) found = 1'b1;
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A done job with DEADLINE and NO_FLOW whose last switch away came after
  // its last pass, PYR or GRAD at a striped coarsest level. The passes of the
  // job are in passes.
  function automatic bit cut_after_preemption(input xjob_t j, input longint away_at[$]);
    int last = passes.size() - 1;
    if (int'(j.record[33:32]) != RTM_OUT_DONE || !j.record[36] || !j.record[35]) return 1'b0;
    if (away_at.size() == 0 || last < 0 || !passes[last].completed) return 1'b0;
    if (away_at[away_at.size()-1] <= passes[last].t_end) return 1'b0;
    if (last == 0) return passes[0].kind == K_PYR;
    return last == 1 && passes[1].kind == K_GRAD && passes[1].level == j.job.levels &&
        striped(j.job, passes[1].level);
  endfunction

  // Check one finished job of a context against its own passes and copies
  task automatic check_x_job(input int c, input xjob_t j);
    int first;
    int preempts;
    longint away;
    longint t_end;
    sb_t st;
    sb_t final_st;
    bit ok;
    int outcome;
    longint away_at[$];
    int next_away;
    int last_level;
    int solves;
    bit saved_grad;
    bit saved_du;
    bit saved_flow;
    int saved_level;
    bit restore_due;
    outcome = int'(j.record[33:32]);
    check(j.record[31:0] == j.job.tag, $sformatf("context %0d record tag", c));
    check(outcome == j.outcome, $sformatf("context %0d tag %h outcome %0d expected %0d", c,
                                          j.job.tag, outcome, j.outcome));
    // Passes of this job, in launch order
    passes.delete();
    pass_cmds.delete();
    first = -1;
    t_end = j.t_take;

    // Saved planes of the image, kept by this testbench from the rule of the
    // specification: a SPILL that ends flags every live plane, a pass clears
    // the planes it writes, and the flags belong to the level they were set at
    foreach (xswitches[k]) begin
      if (xswitches[k].to != c && xswitches[k].t > j.t_take && xswitches[k].t < j.t_record)
        away_at.push_back(xswitches[k].t);
    end
    next_away = 0;
    last_level = 0;
    solves = 0;
    saved_grad = 1'b0;
    saved_du = 1'b0;
    saved_flow = 1'b0;
    saved_level = -1;
    restore_due = 1'b0;
    foreach (xpass[i]) begin
      if (xpass[i].ctx != c || xpass[i].p.t_start < j.t_take || xpass[i].p.t_start > j.t_record)
        continue;

      // Check the preemptions before this entry
      while (next_away < away_at.size() && away_at[next_away] < xpass[i].p.t_start) begin
        check_unspilled(c, j.job, away_at[next_away], last_level, planned_level(c, j, i),
                        saved_level, saved_grad, saved_du, saved_flow, restore_due);
        next_away++;
      end

      if (first < 0) first = i;
      if (xpass[i].p.completed && xpass[i].p.t_end > t_end) t_end = xpass[i].p.t_end;
      if (xpass[i].copy) begin
        // The copy serves the next pass of the job in its plan
        cmd_t expected[$];
        bit restore;
        bit live_a;
        bit live_b;
        bit copy_a;
        bit a_du;
        bit copy_b;
        bit ends;
        int level;
        restore = restore_due;
        ends = next_pass_level(c, j, i + 1) < 0 && ended_without_flow(j);
        level = planned_level(c, j, i + 1);
        if (level < 0) begin
          check(outcome != RTM_OUT_DONE, "a finished job ends with a pass, not a copy");
          continue;
        end
        live_image(j.job, last_level, level, live_a, live_b);
        if (saved_level != level) {saved_grad, saved_du, saved_flow} = 3'b000;
        saved_level = level;
        if (restore) begin
          copy_a = live_a;
          a_du = 1'b0;
          copy_b = live_b;
        end else begin
          copy_a = live_a && !(saved_grad && saved_du);
          a_du = saved_grad;
          copy_b = live_b && !saved_flow;
        end
        expected_copy(j.job, level, restore, copy_a, a_du, copy_b, expected);
        check(expected.size() != 0, $sformatf(
              "context %0d %s before level %0d copies a plane that needs it", c,
              restore ? "RESTORE" : "SPILL", level));
        check(cmd_bytes(xpass[i].cmds) == cmd_bytes(expected), $sformatf(
              "context %0d %s before level %0d moves %0d bytes, the rule gives %0d", c,
              restore ? "RESTORE" : "SPILL", level, cmd_bytes(xpass[i].cmds),
              cmd_bytes(expected)));
        check(same_cmds(xpass[i].cmds, expected), $sformatf(
              "context %0d %s before level %0d has the image segments", c,
              restore ? "RESTORE" : "SPILL", level));
        if (!same_cmds(xpass[i].cmds, expected)) begin
          foreach (xpass[i].cmds[g]) begin
            $display("  got ch %0d base %h rb %0d rows %0d st %0d t %0d", xpass[i].cmds[g].channel,
                     xpass[i].cmds[g].base, xpass[i].cmds[g].row_bytes, xpass[i].cmds[g].rows,
                     xpass[i].cmds[g].stride, xpass[i].cmds[g].target);
          end
          foreach (expected[g]) begin
            $display("  expected ch %0d base %h rb %0d rows %0d st %0d t %0d", expected[g].channel,
                     expected[g].base, expected[g].row_bytes, expected[g].rows, expected[g].stride,
                     expected[g].target);
          end
        end
        if (restore) begin
          seen_x_restore++;
          if (ends) begin
            check(xpass[i].p.completed && xpass[i].p.t_end < j.t_record,
                  "the RESTORE of a job refused after it ends before the record");
          end else begin
            check(i + 1 < xpass.size() && xpass[i+1].ctx == c && !xpass[i+1].copy,
                  "a pass of the job follows its RESTORE");
          end
        end else begin
          seen_x_spill++;
          if (copy_a && a_du) seen_x_spill_du++;
          if (copy_a && live_b && !copy_b) seen_x_spill_kept_flow++;
          // A RESTORE follows at once when the high context is no longer ready
          check(i + 1 < xpass.size() && (xpass[i+1].ctx != c || xpass[i+1].copy),
                "the other context or a RESTORE follows a SPILL");
          if (xpass[i].p.completed) begin
            saved_grad = saved_grad || live_a;
            saved_du   = saved_du || live_a;
            saved_flow = saved_flow || live_b;
          end
        end
        restore_due = !restore;
        continue;
      end

      // Clear the flags of the planes the pass writes. The even SOLVE passes
      // of a striped level write the second du plane, which is no image plane.
      if (xpass[i].p.level != last_level) solves = 0;
      case (xpass[i].p.kind)
        K_SOLVE0: {saved_grad, saved_du} = 2'b00;
        K_GRAD: saved_grad = 1'b0;
        K_SOLVE: begin
          if (!mid_stripe(xpass[i].p)) solves++;
          if (!striped(j.job, xpass[i].p.level) || solves % 2 == 1) saved_du = 1'b0;
        end
        K_FINAL, K_PROP, K_ZERO: saved_du = 1'b0;
        default: ;
      endcase
      last_level = xpass[i].p.level;
      passes.push_back(xpass[i].p);
      pass_cmds.push_back(xpass[i].cmds);
    end

    // Check a preemption after the last pass of a job that its deadline
    // check then ended with nothing to write, and the RESTORE of its image
    while (next_away < away_at.size()) begin
      check_unspilled(c, j.job, away_at[next_away], last_level, planned_level(c, j, xpass.size()),
                      saved_level, saved_grad, saved_du, saved_flow, restore_due);
      next_away++;
    end
    if (outcome == RTM_OUT_DONE) begin
      check(!restore_due, $sformatf("context %0d tag %h restores its image before it ends", c,
                                    j.job.tag));
    end

    // Preemptions: the engine went to the other context while the job was in progress
    preempts = 0;
    away = 0;
    for (int k = 0; k < xswitches.size(); k++) begin
      // A job end hands the engine over only after its record
      if (xswitches[k].to != c && xswitches[k].t > j.t_take && xswitches[k].t < j.t_record) begin
        longint back = -1;
        for (int m = k + 1; m < xswitches.size() && back < 0; m++) begin
          if (xswitches[m].to == c) back = xswitches[m].t;
        end
        preempts++;
        // The grant cycle of the return counts as preempted. A job aborted
        // while preempted never returns.
        if (back >= 0 && back <= j.t_record) away += back - xswitches[k].t + 1;
      end
    end
    if (preempts != 0) seen_x_preempt++;
    check(longint'(j.record[255:224]) == preempts, $sformatf(
          "context %0d tag %h preemptions %0d expected %0d", c, j.job.tag, j.record[255:224],
          preempts));
    check(longint'(j.record[159:128]) == j.rd1 - j.rd0 &&
          longint'(j.record[191:160]) == j.wr1 - j.wr0, $sformatf(
          "context %0d traffic %0d/%0d expected %0d/%0d", c, j.record[159:128], j.record[191:160],
          j.rd1 - j.rd0, j.wr1 - j.wr0));
    if (outcome != RTM_OUT_DONE) return;
    check(longint'(j.record[287:256]) == away, $sformatf(
          "context %0d tag %h preempted cycles %0d expected %0d", c, j.job.tag, j.record[287:256],
          away));
    if (cut_after_preemption(j, away_at)) begin
      // Count to the record a job preempted after its last pass and then
      // ended without flow, within the 4 cycles of check_end_cycles
      longint ends = j.t_record + 1 - j.t_take;
      longint sum = longint'(j.record[127:96]) + longint'(j.record[287:256]);
      check(sum >= ends - 4 && sum <= ends + 4, $sformatf(
            "context %0d cycles %0d + %0d of a job preempted after pass kind %0d and ended without flow make the time %0d to its record",
            c, j.record[127:96], j.record[287:256], passes[passes.size()-1].kind, ends));
      if (passes[passes.size()-1].kind == K_GRAD) seen_x_end_after_grad++;
      else seen_x_end_after_pyr++;
    end else begin
      check(longint'(j.record[127:96]) + longint'(j.record[287:256]) == t_end + 1 - j.t_take,
            $sformatf("context %0d cycles %0d + %0d make the wall time %0d", c, j.record[127:96],
                      j.record[287:256], t_end + 1 - j.t_take));
    end

    // The passes follow the rules of a job run alone
    current_job = j.job;
    t_take = j.t_take;
    t_record = j.t_record;
    check_pass_details(j.job);
    st.level = 0;
    st.count = 0;
    st.writeout = 1'b0;
    st.early = 0;
    st.counts = '{0, 0, 0, 0};
    st.deadline = 1'b0;
    st.dl_level = 0;
    st.dl_pass = 0;
    st.no_flow = 1'b0;
    st.measured = -1;
    st.clamped = 0;
    st.stripe = 0;
    st.acc_part = 0;
    st.t_first = 0;
    st.next_kind = K_PYR;
    ok = (passes.size() != 0) && passes[0].kind == K_PYR;
    if (ok) begin
      st = after_pass(j.job, st, passes[0], 1'b0);
      ok = walk(j.job, st, 1, 1'b0, 1'b0, final_st);
    end
    check(ok, $sformatf("context %0d tag %h: %0d passes follow the rules", c, j.job.tag,
                        passes.size()));
    if (ok) begin
      check(int'(j.record[47:40]) == final_st.early, "early flags");
      for (int l = 0; l < 4; l++) begin
        check(int'(j.record[64+8*l+:8]) == final_st.counts[l], $sformatf(
              "context %0d passes at level %0d: %0d expected %0d", c, l + 1, j.record[64+8*l+:8],
              final_st.counts[l]));
      end
      check(int'(j.record[223:192]) == final_st.clamped, "clamped sum");
    end
  endtask

  // True when the next pass of the same context is a later stripe of the
  // same striped SOLVE pass
  function automatic bit stripe_continues(input int i);
    for (int k = i + 1; k < xpass.size(); k++) begin
      if (xpass[k].ctx != xpass[i].ctx || xpass[k].copy) continue;
      return xpass[i].p.kind == K_SOLVE && xpass[k].p.kind == K_SOLVE &&
          xpass[i].p.pcfg[RTM_PCFG_STRIPED_BIT] && xpass[k].p.pcfg[RTM_PCFG_STRIPED_BIT] &&
          xpass[k].p.level == xpass[i].p.level &&
          xpass[k].p.pcfg[RTM_PCFG_SX0_LSB+:12] > xpass[i].p.pcfg[RTM_PCFG_SX0_LSB+:12];
    end
    return 1'b0;
  endfunction

  // Rules over the whole log of a two-context case. With a fixed high
  // context, a low pass that ended while the high context had a descriptor
  // is followed by a SPILL or by the high context, unless it was a RESTORE.
  task automatic check_x_log(input int high);
    int low = 1 - high;
    check(x_errors == 0, $sformatf("%0d commands or records outside a job", x_errors));
    for (int i = 0; i + 1 < xpass.size(); i++) begin
      if (high < 0 || i >= x_high_ready.size()) continue;
      if (xpass[i].ctx != low || xpass[i].copy || !xpass[i].p.completed) continue;

      // A stripe followed by a later stripe of the same pass is no boundary
      if (stripe_continues(i)) begin
        check(xpass[i+1].ctx == low && !xpass[i+1].copy, $sformatf(
              "stripe %0d of the low context at %0d runs on without a switch", i,
              xpass[i].p.t_end));
        continue;
      end
      if (!x_high_ready[i][high]) continue;

      // An abort of the high context after the pass end can leave it nothing to run
      begin
        bit raced = 1'b0;
        foreach (xaborts[a]) begin
          if (xaborts[a].ctx == high && xaborts[a].t >= xpass[i].p.t_end &&
              xaborts[a].t <= xpass[i+1].p.t_start)
            raced = 1'b1;
        end
        if (raced) continue;
      end
      check(xpass[i+1].ctx == high || xpass[i+1].copy, $sformatf(
            "pass %0d of the low context at %0d is followed by a preemption", i,
            xpass[i].p.t_end));
    end
  endtask

  // Check every job of both contexts in submission order
  task automatic check_x_jobs(input int n0, input int n1);
    check(xjobs0.size() == n0 && xjobs1.size() == n1, $sformatf(
          "jobs taken %0d/%0d expected %0d/%0d", xjobs0.size(), xjobs1.size(), n0, n1));
    foreach (xjobs0[i]) begin
      check(xjobs0[i].done, "context 0 job has its record");
      if (xjobs0[i].done) check_x_job(0, xjobs0[i]);
    end
    foreach (xjobs1[i]) begin
      check(xjobs1[i].done, "context 1 job has its record");
      if (xjobs1[i].done) check_x_job(1, xjobs1[i]);
    end
  endtask

  // The high context runs the jobs it had queued when it took the engine
  // from a low job, then the engine returns to the low job. An abort of the
  // high context ends its batch, so it takes no descriptor after the abort
  // until the engine has returned to the low job.
  task automatic check_x_batches(input int high, input bit exact);
    for (int k = 0; k + 1 < xswitches.size(); k++) begin
      int ran = 0;
      int late = 0;
      longint from = xswitches[k].t;
      longint back = xswitches[k+1].t;
      longint aborted = -1;
      bit low_active = 1'b0;
      if (xswitches[k].to != high) continue;
      foreach (xaborts[a]) begin
        if (aborted < 0 && xaborts[a].ctx == high && xaborts[a].t >= from && xaborts[a].t < back)
          aborted = xaborts[a].t;
      end
      if (high == 1) begin
        foreach (xjobs0[i]) if (xjobs0[i].t_take < from && xjobs0[i].t_record > back) low_active = 1'b1;
        foreach (xjobs1[i]) begin
          if (xjobs1[i].t_take < from || xjobs1[i].t_take >= back) continue;
          if (aborted >= 0 && xjobs1[i].t_take > aborted) late++;
          else ran++;
        end
      end else begin
        foreach (xjobs1[i]) if (xjobs1[i].t_take < from && xjobs1[i].t_record > back) low_active = 1'b1;
        foreach (xjobs0[i]) begin
          if (xjobs0[i].t_take < from || xjobs0[i].t_take >= back) continue;
          if (aborted >= 0 && xjobs0[i].t_take > aborted) late++;
          else ran++;
        end
      end
      if (!low_active) continue;
      seen_x_batch++;
      if (aborted >= 0) begin
        seen_x_batch_abort++;
        check(late == 0, $sformatf(
              "high context %0d took %0d jobs in its batch after its abort at %0d", high, late,
              aborted));
        check(ran <= xswitches[k].queued, $sformatf(
              "high context ran %0d jobs before its abort in a batch of %0d", ran,
              xswitches[k].queued));
      end else if (exact) begin
        check(ran == xswitches[k].queued, $sformatf(
              "high context ran %0d jobs of a batch of %0d", ran, xswitches[k].queued));
      end else begin
        check(ran <= xswitches[k].queued && ran >= 1, $sformatf(
              "high context ran %0d jobs of a batch of at most %0d", ran, xswitches[k].queued));
      end
    end
  endtask

  task automatic x_begin(input string name, input bit [1:0] mode_value);
    $display("test: two contexts, %s", name);
    wait (!busy && !busy1);
    @(negedge clk);
    two_ctx_case = 1'b1;
    x_started = 1'b1;
    sched_mode = mode_value;
    xpass.delete();
    xjobs0.delete();
    xjobs1.delete();
    xtakes.delete();
    xswitches.delete();
    xaborts.delete();
    x_high_ready.delete();
    xq0.delete();
    xq1.delete();
    cq_count = '{0, 0};
    cq_hold = '{0, 0};
    x_errors = 0;
    x_prev_run = run_ctx;
  endtask

  // Wait until every queue is empty and both contexts are idle
  task automatic x_settle();
    int guard = 0;
    while ((xq0.size() != 0 || xq1.size() != 0 || busy || busy1 || cmpl_valid || cmpl1_valid) &&
           guard < 20 * JOB_TIMEOUT) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 20 * JOB_TIMEOUT, "two-context case finishes");
    repeat (4) @(negedge clk);
  endtask

  task automatic x_end();
    two_ctx_case = 1'b0;
    desc_valid  = 1'b0;
    desc1_valid = 1'b0;
    cmpl_ready  = 1'b0;
    cmpl1_ready = 1'b0;
    desc_count  = '0;
    sched_mode  = RTM_SCHED_EQUAL;
    repeat (4) @(negedge clk);
  endtask

  // A job with four levels whose levels 3 and 4 sit in the scratchpad
  function automatic job_t image_job(input int levels = 0);
    /*verilator no_inline_task*/
    job_t job;
    do begin
      job = base_job();
      job.levels = (levels != 0) ? levels : 3 + int'($urandom % 2);
    end while (expected_check(job) != 0 || (SPAD_EN != 0 && !spad_fits(job)));
    for (int l = 0; l < 4; l++) job.caps[l] = int'($urandom % 5);
    return job;
  endfunction

  function automatic job_t small_job();
    /*verilator no_inline_task*/
    job_t job;
    do job = base_job(40, 40); while (expected_check(job) != 0);
    return job;
  endfunction

  // Count normal passes of a context in the log
  function automatic int x_passes_of(input int c);
    int n = 0;
    foreach (xpass[i]) if (xpass[i].ctx == c && !xpass[i].copy) n++;
    return n;
  endfunction

  task automatic test_x_equal();
    x_begin("equal mode takes the other context at each job end", RTM_SCHED_EQUAL);
    for (int n = 0; n < 3; n++) begin
      xq0.push_back(small_job());
      xq1.push_back(small_job());
    end
    x_settle();
    for (int i = 1; i < xtakes.size(); i++) begin
      check(xtakes[i] != xtakes[i-1], "equal mode alternates while both contexts are ready");
    end
    check(xswitches.size() <= 6, "no preemption in equal mode");
    check_x_jobs(3, 3);
    check_x_log(-1);
    x_end();
  endtask

  // A low job preempted after a random number of its passes
  task automatic test_x_preempt(input int count);
    for (int n = 0; n < count; n++) begin
      int high = int'($urandom % 2);
      int after;
      job_t job;
      int queued;
      x_begin($sformatf("context %0d high preempts a low job", high),
              high ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH);
      job = image_job();
      if (high == 1) xq0.push_back(job);
      else xq1.push_back(job);
      after = 1 + int'($urandom % 12);
      while (x_passes_of(1 - high) < after && (busy || busy1 || xq0.size() || xq1.size()))
        @(negedge clk);
      repeat ($urandom % 40) @(negedge clk);
      queued = 1 + int'($urandom % 3);
      for (int q = 0; q < queued; q++) begin
        if (high == 1) xq1.push_back(small_job());
        else xq0.push_back(small_job());
      end
      x_settle();
      check_x_jobs(high ? 1 : queued, high ? queued : 1);
      check_x_log(high);
      check_x_batches(high, 1'b1);
      x_end();
    end
  endtask

  // Whether the low job's pass of a kind has been launched and has not ended
  function automatic bit x_pass_running(input int c, input int kind);
    foreach (xpass[i]) begin
      if (xpass[i].ctx == c && !xpass[i].copy && xpass[i].p.kind == kind && !xpass[i].p.completed)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A three-level job whose level 3 is striped and held in the scratchpad
  function automatic job_t spad_striped_job();
    job_t job;
    do begin
      job = sized_job(8 * STRIPE_W + 1 + int'($urandom % (2 * LINE_W - 8 * STRIPE_W)),
                      32 + int'($urandom % 49), 3);
    end while (expected_check(job) != 0 || !spad_fits(job) || !striped(job, 3));
    return job;
  endfunction

  // A low job preempted at the boundary after its last pass and then ended
  // without flow by its deadline check: after PYR with a budget of 1, and in
  // a striped build after GRAD at a striped coarsest level with a budget
  // that refuses the first SOLVE. GRAD at level 1 leaves no image, and GRAD
  // at a level 3 in the scratchpad leaves A(3) live, which is spilled and
  // restored around the other context's job.
  task automatic test_x_deadline_end();
    int variants = !STRIPED_BUILD ? 1 : (SPAD_EN != 0 && SPAD_STRIPES) ? 3 : 2;
    if (STRIPED_BUILD && variants < 3) begin
      $display("test: two contexts, no level 3 in the scratchpad is striped in this build (stripe line %0d, level 3 at most %0d wide)",
               STRIPE_W, (LINE_W + 3) / 4);
    end
    for (int n = 0; n < variants; n++) begin
      bit after_grad = n > 0;
      bit spad_level3 = n == 2;
      int kind = after_grad ? K_GRAD : K_PYR;
      int coarsest;
      int guard = 0;
      int reached_before = after_grad ? seen_x_end_after_grad : seen_x_end_after_pyr;
      longint budget;
      job_t job;
      string where;

      // Choose the job and its budget
      if (after_grad) begin
        job = spad_level3 ? spad_striped_job() : striped_job(1);
        job.caps = '{2, 2, 2, 2};
        refusal_budget(job, K_SOLVE, job.levels, 1, budget);
        if (budget == 0) continue;
        job.tag = $urandom;
        job.budget = budget;
      end else begin
        job = sized_job(14 + int'($urandom % 51), 14 + int'($urandom % 51), 1 + int'($urandom % 2));
        job.caps = '{2, 2, 2, 2};
        job.budget = 1;
      end
      coarsest = job.levels;

      // Push the high job while the last pass of the low job runs
      where = $sformatf("a low job of %0d x %0d with %0d levels preempted after pass kind %0d and ended without flow",
                        job.width, job.height, job.levels, kind);
      if (spad_level3) where = {where, ", level 3 striped in the scratchpad"};
      x_begin(where, RTM_SCHED_CTX1_HIGH);
      xq0.push_back(job);
      while (!x_pass_running(0, kind) && guard < JOB_TIMEOUT) begin
        @(negedge clk);
        guard++;
      end
      check(guard < JOB_TIMEOUT, $sformatf("the low job launches pass kind %0d", kind));
      xq1.push_back(small_job());
      x_settle();
      check_x_jobs(1, 1);
      check_x_log(1);
      check_x_batches(1, 1'b1);

      // Check that the job reached the case
      check(xjobs0.size() == 1 && xjobs0[0].done && xjobs0[0].record[36] && xjobs0[0].record[35] &&
                int'(xjobs0[0].record[39:37]) == coarsest && xjobs0[0].record[55:48] == 0 &&
                xjobs0[0].record[95:64] == 0 && xjobs0[0].record[255:224] == 1 &&
                (after_grad ? seen_x_end_after_grad : seen_x_end_after_pyr) == reached_before + 1,
            $sformatf("the low job was preempted after pass kind %0d and ended without flow at level %0d",
                      kind, coarsest));

      // Check that A(3) was spilled after GRAD and restored before the record
      if (spad_level3 && xjobs0.size() == 1 && xjobs0[0].done) begin
        xjob_t j = xjobs0[0];
        longint grad_end = -1;
        longint spill_end = -1;
        longint restore_end = -1;
        int copies = 0;
        foreach (xpass[i]) begin
          if (xpass[i].ctx != 0) continue;
          if (!xpass[i].copy && xpass[i].p.kind == K_GRAD) grad_end = xpass[i].p.t_end;
          if (xpass[i].copy) begin
            copies++;
            if (copies == 1 && xpass[i].p.completed && xpass[i].p.t_start > grad_end)
              spill_end = xpass[i].p.t_end;
            if (copies == 2 && xpass[i].p.completed && xpass[i].p.t_start > spill_end)
              restore_end = xpass[i].p.t_end;
          end
        end
        check(grad_end >= 0 && copies == 2 && spill_end > grad_end && restore_end > spill_end &&
                  restore_end < j.t_record,
              $sformatf("the low job spilled after GRAD at %0d (SPILL ended at %0d) and restored before its record (RESTORE ended at %0d, record at %0d, %0d copies)",
                        grad_end, spill_end, restore_end, j.t_record, copies));
        $display("test: two contexts, take at %0d, GRAD ended at %0d, SPILL at %0d, RESTORE at %0d, record at %0d: CQ_CYCLES %0d + CQ_PREEMPT_CYCLES %0d = %0d, take to record %0d",
                 j.t_take, grad_end, spill_end, restore_end, j.t_record, j.record[127:96],
                 j.record[287:256], longint'(j.record[127:96]) + longint'(j.record[287:256]),
                 j.t_record + 1 - j.t_take);
      end
      x_end();
    end
  endtask

  // The high context pushes jobs without pause during a low job
  task automatic test_x_flood();
    int high = 1;
    job_t job;
    x_begin("high context pushes jobs without pause", RTM_SCHED_CTX1_HIGH);
    job = image_job();
    for (int l = 0; l < 4; l++) job.caps[l] = 3 + int'($urandom % 3);
    job.thresh = 0;
    xq0.push_back(job);
    while (!busy) @(negedge clk);
    while (xjobs0.size() == 0 || !xjobs0[0].done) begin
      if (xq1.size() < 2) xq1.push_back(small_job());
      @(negedge clk);
    end
    x_settle();
    check_x_jobs(1, xjobs1.size());
    check_x_log(high);
    check_x_batches(high, 1'b1);
    check(xjobs0[0].record[255:224] >= 2, "the low job was preempted more than once");
    x_end();
  endtask

  // A job for repeated preemptions: four levels, or in the striped build
  // often a striped level 3 in the scratchpad, or a striped level 1 where
  // level 3 cannot stripe
  function automatic job_t repeat_job(input bit wide);
    /*verilator no_inline_task*/
    job_t job;
    do begin
      job = wide ? base_job(2 * LINE_W - 20, 60) : base_job();
      job.levels = 4;
    end while (expected_check(job) != 0 || (SPAD_EN != 0 && !spad_fits(job)) ||
               (wide && !striped(job, SPAD_STRIPES ? 3 : 1)));
    job.caps = '{2, 3, 3 + int'($urandom % 3), 3 + int'($urandom % 3)};
    job.thresh = 0;
    job.budget = 0;
    return job;
  endfunction

  // The high context preempts a low job at every boundary, so that each
  // level sees SPILLs of changed planes only and preemptions with no SPILL
  task automatic test_x_repeat();
    for (int n = 0; n < 4; n++) begin
      int high = n % 2;
      bit wide = STRIPED_BUILD && n >= 2;
      job_t job;
      string what = "job";
      if (wide) what = "striped job";
      x_begin($sformatf("context %0d high preempts a %s at every boundary", high, what),
              high ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH);
      job = repeat_job(wide);
      if (high == 1) xq0.push_back(job);
      else xq1.push_back(job);
      while (high == 1 ? !busy : !busy1) @(negedge clk);
      while (high == 1 ? (xjobs0.size() == 0 || !xjobs0[0].done) :
                         (xjobs1.size() == 0 || !xjobs1[0].done)) begin
        if (high == 1 && xq1.size() < 2) xq1.push_back(small_job());
        if (high == 0 && xq0.size() < 2) xq0.push_back(small_job());
        @(negedge clk);
      end
      x_settle();
      check_x_jobs(xjobs0.size(), xjobs1.size());
      check_x_log(high);
      check_x_batches(high, 1'b1);
      x_end();
    end
    if (SPAD_EN != 0) begin
      check(seen_x_spill_du > 0 && seen_x_no_spill > 0 && seen_x_spill_kept_flow > 0, $sformatf(
            "SPILLs of du alone %0d, with a saved flow plane %0d, preemptions with no SPILL %0d",
            seen_x_spill_du, seen_x_spill_kept_flow, seen_x_no_spill));
    end
    if (SPAD_EN != 0 && SPAD_STRIPES) begin
      check(seen_x_no_spill_striped > 0, $sformatf(
            "preemptions with no SPILL at a striped level %0d", seen_x_no_spill_striped));
    end
  endtask

  // Abort a preempted low job, and the high context during a SPILL or RESTORE
  task automatic test_x_abort();
    job_t job;
    bit aborted_low;
    // Abort of the preempted low job
    x_begin("abort of a preempted job", RTM_SCHED_CTX1_HIGH);
    job = image_job();
    job.caps = '{3, 3, 3, 3};
    job.thresh = 0;
    xq0.push_back(job);
    while (!busy) @(negedge clk);
    while (x_passes_of(0) < 3 && busy) @(negedge clk);
    xq1.push_back(small_job());
    xq1.push_back(small_job());
    aborted_low = 1'b0;
    while (busy1 || xq1.size() != 0 || busy) begin
      @(negedge clk);
      if (!aborted_low && preempted[0]) begin
        repeat ($urandom % 30) @(negedge clk);
        if (preempted[0]) begin
          aborted_low = 1'b1;
          xq0.delete();
          abort_cmd <= 1'b1;
          @(negedge clk);
          abort_cmd <= 1'b0;
          seen_x_abort_preempted++;
          xjobs0[0].outcome = RTM_OUT_ABORTED;
          @(negedge clk);
          check(!saved[0], "abort drops the saved image");
        end
      end
    end
    x_settle();
    foreach (xpass[i]) begin
      if (aborted_low && xpass[i].ctx == 0 && xjobs0[0].done &&
          xpass[i].p.t_start > xjobs0[0].t_record - 8) begin
        check(0, "no traffic of the aborted preempted job");
      end
    end
    check_x_jobs(1, 2);
    check_x_log(-1);
    x_end();

    // Abort of the high context during the SPILL and during the RESTORE
    for (int n = 0; n < 4; n++) begin
      bit during_restore = n[0];
      bit hit = 1'b0;
      x_begin(during_restore ? "abort of the high context during a RESTORE" :
              "abort of the high context during a SPILL", RTM_SCHED_CTX1_HIGH);
      job = image_job(4);
      job.caps = '{2, 2, 3, 3};
      job.thresh = 0;
      xq0.push_back(job);
      // Wait for level 3 to start, where the image is live
      while (busy || xq0.size() != 0) begin
        @(negedge clk);
        if (xpass.size() != 0 && xpass[$].ctx == 0 && !xpass[$].copy && xpass[$].p.level == 3 &&
            xpass[$].p.kind != K_SOLVE0 && xpass[$].p.kind != K_GRAD && xpass[$].p.kind != K_ZERO)
          break;
      end
      xq1.push_back(small_job());
      while ((busy || busy1 || xq1.size() != 0) && !hit) begin
        @(negedge clk);
        if (dma_copy && run_ctx == 0 && (during_restore == (xpass.size() != 0 &&
            xpass[$].copy && xjobs1.size() != 0 && xjobs1[0].done))) begin
          repeat ($urandom % 24) @(negedge clk);
          if (!during_restore) xq1.push_back(small_job());
          else xq1.push_back(small_job());
          @(negedge clk);
          xq1.delete();
          abort1_cmd <= 1'b1;
          @(negedge clk);
          abort1_cmd <= 1'b0;
          hit = 1'b1;
          seen_x_abort_copy++;
        end
      end
      x_settle();
      foreach (xjobs1[i]) if (xjobs1[i].t_take > xjobs1[0].t_take) xjobs1[i].outcome = -1;
      check_x_jobs(1, xjobs1.size());
      check_x_log(-1);
      x_end();
    end
  endtask

  // A halted high context or a full completion queue never preempts
  task automatic test_x_halt();
    job_t job;
    x_begin("high context halted by an AXI error", RTM_SCHED_CTX1_HIGH);
    job = image_job();
    xq0.push_back(job);
    while (!busy) @(negedge clk);
    while (x_passes_of(0) < 2 && busy) @(negedge clk);
    x_fault_ctx = 1;
    xq1.push_back(small_job());
    while (!halted1) @(negedge clk);
    seen_x_halted_high++;
    xq1.push_back(small_job());
    xq1.push_back(small_job());
    while (busy) @(negedge clk);
    check(xq1.size() == 2, "the halted high context takes nothing");
    repeat (20) @(negedge clk);
    xjobs1[0].outcome = RTM_OUT_ERROR;
    err_clear1_cmd <= 1'b1;
    @(negedge clk);
    err_clear1_cmd <= 1'b0;
    x_settle();
    check_x_jobs(1, 3);
    check_x_log(1);
    x_end();

    x_begin("high context with a full completion queue", RTM_SCHED_CTX1_HIGH);
    cq_hold[1] = 1'b1;
    for (int n = 0; n < RTM_CQ_DEPTH; n++) xq1.push_back(small_job());
    while (cq_count[1] < RTM_CQ_DEPTH) @(negedge clk);
    xq1.push_back(small_job());
    xq0.push_back(image_job());
    while (xjobs0.size() == 0 || !xjobs0[0].done) @(negedge clk);
    check(xswitches.size() <= 2 || xjobs0[0].record[255:224] == 0,
          "a full completion queue does not preempt the low job");
    cq_hold[1] = 1'b0;
    x_settle();
    check_x_jobs(1, RTM_CQ_DEPTH + 1);
    check_x_log(1);
    x_end();
  endtask

  // CMD.ABORT of the high context lands in the cycle after a low boundary
  // that decided to preempt. The low job gives up the engine to a context
  // whose queue is already empty, so the engine must come back to it.
  task automatic test_x_abort_boundary();
    for (int high = 0; high < 2; high++) begin
      int low = 1 - high;
      job_t job;
      bit hit = 1'b0;
      bit [31:0] preemptions;
      longint taken;
      int away = 0;
      int back = 0;
      int guard = 0;

      x_begin($sformatf("abort of high context %0d in the cycle after a preempting boundary", high),
              high ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH);

      // Queue a low job of two levels, which never has a scratchpad image
      do begin
        job = small_job();
        job.levels = 2;
      end while (expected_check(job) != 0);
      if (low == 0) xq0.push_back(job);
      else xq1.push_back(job);
      while ((low == 0 ? xjobs0.size() : xjobs1.size()) == 0) @(negedge clk);

      // Give the high context a descriptor during PYR of the low job
      if (high == 1) xq1.push_back(small_job());
      else xq0.push_back(small_job());

      // Empty the high queue and pulse its abort in the cycle of the yield.
      // Drive the lanes here as well, because the offer process may already
      // have run at this edge.
      while (!hit && guard < JOB_TIMEOUT) begin
        @(negedge clk);
        guard++;
        if (dut.yield_cmd[low]) begin
          check(dut.yielded[low], $sformatf("context %0d yields at the boundary without a SPILL", low));
          if (high == 1) begin
            xq1.delete();
            desc1_valid <= 1'b0;
            desc_count[7:4] <= 4'd0;
            abort1_cmd <= 1'b1;
          end else begin
            xq0.delete();
            desc_valid <= 1'b0;
            desc_count[3:0] <= 4'd0;
            abort_cmd <= 1'b1;
          end
          hit = 1'b1;
          @(negedge clk);
          abort_cmd  <= 1'b0;
          abort1_cmd <= 1'b0;
        end
      end
      check(hit, $sformatf("context %0d reaches a boundary that preempts it", low));
      if (hit) seen_x_abort_boundary++;

      // Check the return to the low job and its record
      x_settle();
      check_x_jobs(low == 0 ? 1 : 0, low == 1 ? 1 : 0);
      check_x_log(-1);
      preemptions = (low == 0) ? xjobs0[0].record[255:224] : xjobs1[0].record[255:224];
      check(preemptions == 32'd1, $sformatf(
            "context %0d counts the preemption it yielded for, record shows %0d", low,
            preemptions));
      taken = (low == 0) ? xjobs0[0].t_take : xjobs1[0].t_take;
      foreach (xswitches[k]) begin
        if (xswitches[k].t <= taken) continue;
        if (xswitches[k].to == high) away++;
        else back++;
      end
      check(away == 1 && back == 1, $sformatf(
            "the engine went to context %0d and back once during the job, %0d and %0d switches",
            high, away, back));
      x_end();
    end
  endtask

  // Pick of the table in equal mode at a job end or while the engine holds
  // no job: the other context of RUN_CTX if it is ready, else the same one
  function automatic int equal_pick(input int last, input bit [1:0] ready);
    /*verilator no_inline_task*/
    if (ready[1-last]) return 1 - last;
    if (ready[last]) return last;
    return -1;
  endfunction

  // CMD.ABORT of the high context during the first job of a batch of three,
  // followed at once by two new descriptors. The abort ends the batch, so
  // the low job resumes before the new descriptors run, and they form the
  // batch of the next preemption.
  task automatic test_x_abort_batch();
    for (int high = 0; high < 2; high++) begin
      int low = 1 - high;
      job_t job;
      bit hit = 1'b0;
      int guard = 0;
      longint aborted;
      longint first_new;
      bit returned = 1'b0;

      x_begin($sformatf("abort of high context %0d during its batch", high),
              high ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH);

      // Start a long low job and let it run a few passes
      job = image_job();
      job.caps = '{3, 3, 3, 3};
      job.thresh = 0;
      job.budget = 0;
      if (low == 0) xq0.push_back(job);
      else xq1.push_back(job);
      while ((low == 0 ? xjobs0.size() : xjobs1.size()) == 0) @(negedge clk);
      while (x_passes_of(low) < 3) @(negedge clk);

      // Queue a batch of three in the high context
      for (int q = 0; q < 3; q++) begin
        if (high == 1) xq1.push_back(small_job());
        else xq0.push_back(small_job());
      end

      // Abort inside a pass of the first batch job, then push two more
      while (!hit && guard < JOB_TIMEOUT) begin
        @(negedge clk);
        guard++;
        if ((high == 1 ? xjobs1.size() : xjobs0.size()) == 1 && preempted[low] &&
            xpass.size() != 0 && xpass[$].ctx == high && !xpass[$].copy &&
            !xpass[$].p.completed) begin
          repeat ($urandom % 4) @(negedge clk);
          if (xpass[$].p.completed) continue;
          if (high == 1) begin
            xq1.delete();
            desc1_valid <= 1'b0;
            desc_count[7:4] <= 4'd0;
            abort1_cmd <= 1'b1;
            xjobs1[0].outcome = RTM_OUT_ABORTED;
          end else begin
            xq0.delete();
            desc_valid <= 1'b0;
            desc_count[3:0] <= 4'd0;
            abort_cmd <= 1'b1;
            xjobs0[0].outcome = RTM_OUT_ABORTED;
          end
          hit = 1'b1;
          @(negedge clk);
          abort_cmd  <= 1'b0;
          abort1_cmd <= 1'b0;
          for (int q = 0; q < 2; q++) begin
            if (high == 1) xq1.push_back(small_job());
            else xq0.push_back(small_job());
          end
        end
      end
      check(hit, $sformatf("context %0d is aborted during its batch", high));
      x_settle();

      // The engine goes back to the low job between the abort and the first
      // new job of the high context
      check_x_jobs(high == 1 ? 1 : 3, high == 1 ? 3 : 1);
      check_x_log(high);
      check_x_batches(high, 1'b1);
      aborted = -1;
      foreach (xaborts[a]) if (xaborts[a].ctx == high && aborted < 0) aborted = xaborts[a].t;
      first_new = (high == 1) ? ((xjobs1.size() > 1) ? xjobs1[1].t_take : -1) :
                                ((xjobs0.size() > 1) ? xjobs0[1].t_take : -1);
      foreach (xswitches[k]) begin
        if (xswitches[k].to == low && xswitches[k].t > aborted && xswitches[k].t < first_new)
          returned = 1'b1;
      end
      check(aborted >= 0 && first_new > aborted && returned, $sformatf(
            "the low job resumes after the abort at %0d and before the next high job at %0d",
            aborted, first_new));

      // The new descriptors run in the next preemption of the low job
      check(first_new >= 0 && first_new < ((low == 0) ? xjobs0[0].t_record : xjobs1[0].t_record),
            "the new high jobs run while the low job is preempted again");
      x_end();
    end

    // CMD.ABORT of the high context in the cycle in which a low job of two
    // levels, which has no image, gives up the engine. The high context
    // takes nothing, and a descriptor that it receives two cycles later, as
    // soon as the next APB write could push it, waits for the low job.
    for (int high = 0; high < 2; high++) begin
      int low = 1 - high;
      job_t job;
      job_t late_job;
      bit hit = 1'b0;
      int guard = 0;
      longint aborted;
      longint first_new;
      bit returned = 1'b0;

      x_begin($sformatf("abort of high context %0d as the low job gives up the engine", high),
              high ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH);
      do begin
        job = small_job();
        job.levels = 2;
        job.caps = '{3, 3, 0, 0};
        job.thresh = 0;
        job.budget = 0;
      end while (expected_check(job) != 0);
      if (low == 0) xq0.push_back(job);
      else xq1.push_back(job);
      while ((low == 0 ? xjobs0.size() : xjobs1.size()) == 0) @(negedge clk);
      if (high == 1) xq1.push_back(small_job());
      else xq0.push_back(small_job());

      // Abort in the cycle of the give-up, push two cycles after it
      while (!hit && guard < JOB_TIMEOUT) begin
        @(negedge clk);
        guard++;
        if (dut.yield_cmd[low]) begin
          check(dut.yielded[low], $sformatf("context %0d yields at the boundary without a SPILL", low));
          if (high == 1) begin
            xq1.delete();
            desc1_valid <= 1'b0;
            desc_count[7:4] <= 4'd0;
            abort1_cmd <= 1'b1;
          end else begin
            xq0.delete();
            desc_valid <= 1'b0;
            desc_count[3:0] <= 4'd0;
            abort_cmd <= 1'b1;
          end
          hit = 1'b1;
          @(negedge clk);
          abort_cmd  <= 1'b0;
          abort1_cmd <= 1'b0;
          @(negedge clk);
          late_job = small_job();
          if (high == 1) begin
            xq1.push_back(late_job);
            desc1_valid <= 1'b1;
            desc1_data <= pack_desc(late_job);
            desc_count[7:4] <= 4'd1;
          end else begin
            xq0.push_back(late_job);
            desc_valid <= 1'b1;
            desc_data <= pack_desc(late_job);
            desc_count[3:0] <= 4'd1;
          end
        end
      end
      check(hit, $sformatf("context %0d reaches a boundary that preempts it", low));
      if (hit) seen_x_abort_giveup++;
      x_settle();

      // The low job resumes first, and the new job runs in its next preemption
      check_x_jobs(1, 1);
      check_x_log(high);
      check_x_batches(high, 1'b1);
      aborted = -1;
      foreach (xaborts[a]) if (xaborts[a].ctx == high && aborted < 0) aborted = xaborts[a].t;
      first_new = (high == 1) ? ((xjobs1.size() > 0) ? xjobs1[0].t_take : -1) :
                                ((xjobs0.size() > 0) ? xjobs0[0].t_take : -1);
      foreach (xswitches[k]) begin
        if (xswitches[k].to == low && xswitches[k].t > aborted && xswitches[k].t < first_new)
          returned = 1'b1;
      end
      check(aborted >= 0 && first_new > aborted && returned, $sformatf(
            "the low job resumes after the abort at %0d and before the next high job at %0d",
            aborted, first_new));
      check(first_new >= 0 && first_new < ((low == 0) ? xjobs0[0].t_record : xjobs1[0].t_record),
            "the new high job runs while the low job is preempted again");
      x_end();
    end

    // The same abort at the give-up, but the mode is equal by the next pick
    // and the high context has a descriptor again. The offer made the high
    // context the one that held the engine last, so the table gives the
    // engine to the preempted low job. A short low job runs first, because a
    // scheduler that kept the choice of its last job end would then pick the
    // high context.
    for (int high = 0; high < 2; high++) begin
      int low = 1 - high;
      job_t job;
      job_t late_job;
      bit hit = 1'b0;
      int guard = 0;
      int expected = -1;
      longint aborted;
      longint first_new;
      longint resumed;
      longint low_record;

      x_begin($sformatf(
              "abort of high context %0d at the give-up, equal mode at the next pick", high),
              RTM_SCHED_EQUAL);
      do begin
        job = small_job();
        job.levels = 2;
        job.caps = '{3, 3, 0, 0};
        job.thresh = 0;
        job.budget = 0;
      end while (expected_check(job) != 0);
      if (low == 0) begin
        xq0.push_back(small_job());
        xq0.push_back(job);
      end else begin
        xq1.push_back(small_job());
        xq1.push_back(job);
      end

      // Make the high context high during the second low job
      while ((low == 0 ? xjobs0.size() : xjobs1.size()) < 2) @(negedge clk);
      sched_mode = high ? RTM_SCHED_CTX1_HIGH : RTM_SCHED_CTX0_HIGH;
      if (high == 1) xq1.push_back(small_job());
      else xq0.push_back(small_job());

      // Abort in the cycle of the give-up, then set equal mode and push in
      // the cycle of the next pick
      while (!hit && guard < JOB_TIMEOUT) begin
        @(negedge clk);
        guard++;
        if (dut.yield_cmd[low]) begin
          check(dut.yielded[low], $sformatf(
                "context %0d yields at the boundary without a SPILL", low));
          if (high == 1) begin
            xq1.delete();
            desc1_valid <= 1'b0;
            desc_count[7:4] <= 4'd0;
            abort1_cmd <= 1'b1;
          end else begin
            xq0.delete();
            desc_valid <= 1'b0;
            desc_count[3:0] <= 4'd0;
            abort_cmd <= 1'b1;
          end
          hit = 1'b1;
          @(negedge clk);
          abort_cmd  <= 1'b0;
          abort1_cmd <= 1'b0;
          @(negedge clk);
          check(int'(run_ctx) == high, $sformatf(
                "RUN_CTX shows high context %0d after its offer, shows %0d", high, run_ctx));
          sched_mode = RTM_SCHED_EQUAL;
          late_job   = small_job();
          if (high == 1) begin
            xq1.push_back(late_job);
            desc1_valid <= 1'b1;
            desc1_data <= pack_desc(late_job);
            desc_count[7:4] <= 4'd1;
          end else begin
            xq0.push_back(late_job);
            desc_valid <= 1'b1;
            desc_data <= pack_desc(late_job);
            desc_count[3:0] <= 4'd1;
          end

          // Both contexts are ready at the pick: the low one with its
          // preempted job, the high one with the new descriptor
          expected = equal_pick(high, 2'b11);
        end
      end
      check(hit, $sformatf("context %0d reaches a boundary that preempts it", low));
      if (hit) seen_x_equal_giveup++;
      x_settle();

      // The engine goes where the table says, and the job that was not
      // chosen waits for the end of the chosen one
      check_x_jobs(low == 0 ? 2 : 1, low == 1 ? 2 : 1);
      check_x_log(-1);
      check_x_batches(high, 1'b1);
      aborted = -1;
      foreach (xaborts[a]) if (xaborts[a].ctx == high && aborted < 0) aborted = xaborts[a].t;
      first_new = (high == 1) ? ((xjobs1.size() > 0) ? xjobs1[0].t_take : -1) :
                                ((xjobs0.size() > 0) ? xjobs0[0].t_take : -1);
      low_record = (low == 0) ? ((xjobs0.size() > 1) ? xjobs0[1].t_record : -1) :
                                ((xjobs1.size() > 1) ? xjobs1[1].t_record : -1);
      resumed = -1;
      foreach (xswitches[k]) begin
        if (resumed < 0 && xswitches[k].to == low && xswitches[k].t > aborted)
          resumed = xswitches[k].t;
      end
      check(expected == low || expected == high,
            $sformatf("the table picks context %0d", expected));
      if (expected == low) begin
        check(aborted >= 0 && resumed > aborted && low_record > resumed && first_new > low_record,
              $sformatf("abort at %0d, low job resumed at %0d, its record at %0d, high take at %0d",
                        aborted, resumed, low_record, first_new));
      end else begin
        check(aborted >= 0 && first_new > aborted && first_new < resumed, $sformatf(
              "abort at %0d, high take at %0d before the low job resumed at %0d", aborted,
              first_new, resumed));
      end
      x_end();
    end
  endtask

  // Random jobs on both contexts with mode changes at random times
  task automatic test_x_random(input int count);
    x_begin("random traffic and mode changes", RTM_SCHED_EQUAL);
    for (int n = 0; n < count; n++) begin
      if ($urandom % 2 == 0) xq0.push_back(($urandom % 2 == 0) ? image_job() : small_job());
      else xq1.push_back(($urandom % 2 == 0) ? image_job() : small_job());
      repeat ($urandom % 600) begin
        @(negedge clk);
        if ($urandom % 300 == 0) sched_mode = 2'($urandom % 3);
      end
    end
    x_settle();
    check_x_jobs(xjobs0.size(), xjobs1.size());
    check_x_log(-1);
    x_end();
  endtask

  // Context 1 stays idle in the single-context cases
  initial
    forever begin
      @(posedge clk);
    if (rst_n && !two_ctx_case) begin
      if (desc1_ready || cmpl1_valid || busy1 || halted1 || aborting1 || err_valid1 ||
          preempted != 2'b00 || saved != 2'b00 ||
          (!x_started && (run_ctx || mode != RTM_SCHED_EQUAL))) begin
        failed++;
        $display("FAIL [%0d]: context 1 or the scheduler moved in a single-context case", cycle);
      end
      if (drained[0] != dma_drained || gdrained != (!busy && dma_drained) || running != busy) begin
        failed++;
        $display("FAIL [%0d]: drained %b gdrained %0d running %0d with busy %0d", cycle, drained,
                 gdrained, running, busy);
      end
      if (err_code1 != 0 || err_channel1 != 0 || err_resp1 != 0 || err_addr1 != 0) begin
        failed++;
        $display("FAIL [%0d]: context 1 holds an error", cycle);
      end
    end
  end

  // Case selection, empty for every case
  string cases;

  function automatic bit case_on(input string name);
    string list;
    int start;
    if (cases == "") return 1'b1;
    list  = {cases, ","};
    start = 0;
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        if (list.substr(start, i - 1) == name) return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  // Compare the nominal length of every deadline check with the reference
  initial
    forever begin
      @(posedge clk);
    if (rst_n && !two_ctx_case && dut.g_ctx[0].u_ctx.dl_pick) begin
      check(longint'(dut.g_ctx[0].u_ctx.dl_nominal) ==
                nominal(current_job, int'(dut.g_ctx[0].u_ctx.kind), int'(dut.g_ctx[0].u_ctx.level)),
            $sformatf("nominal length of kind %0d level %0d is %0d, expected %0d",
                      dut.g_ctx[0].u_ctx.kind, dut.g_ctx[0].u_ctx.level,
                      dut.g_ctx[0].u_ctx.dl_nominal,
                      nominal(current_job, int'(dut.g_ctx[0].u_ctx.kind),
                              int'(dut.g_ctx[0].u_ctx.level))));
      seen_nominal++;
      if (dut.g_ctx[0].u_ctx.kind == 3'(K_GRAD)) seen_grad_nominal++;
      if (dut.g_ctx[0].u_ctx.kind == 3'(K_SOLVE0)) seen_solve0_nominal++;
      if (dut.g_ctx[0].u_ctx.kind == 3'(K_SOLVE) &&
          striped(current_job, int'(dut.g_ctx[0].u_ctx.level)) &&
          stripe_count(current_job, int'(dut.g_ctx[0].u_ctx.level)) > 1) begin
        seen_stripes_nominal++;
      end
    end
    end

  // Trace sequencer states on request
  bit trace;
  int last_state;
  initial trace = $test$plusargs("TRACE");
  always @(posedge clk) begin
    if (trace && int'(dut.g_ctx[0].u_ctx.u_job.state_reg) != last_state) begin
      $display("[%0d] state %0d kind %0d level %0d", cycle, dut.g_ctx[0].u_ctx.u_job.state_reg,
               dut.g_ctx[0].u_ctx.u_job.kind_reg, dut.g_ctx[0].u_ctx.u_job.level_reg);
    end
    last_state <= int'(dut.g_ctx[0].u_ctx.u_job.state_reg);
  end

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display(
        "tb_seq: started, STAGES %0d LINE_W %0d CHAINS %0d CHAIN_W %0d SPAD_EN %0d SPAD_KIB %0d POST_EN %0d TRI_EN %0d",
        STAGES, LINE_W, CHAINS, CHAIN_W, SPAD_EN, SPAD_KIB, POST_EN, TRI_EN);
    desc_valid = 1'b0;
    desc_data = '0;
    cmpl_ready = 1'b0;
    abort_cmd = 1'b0;
    err_clear_cmd = 1'b0;
    desc1_valid = 1'b0;
    desc1_data = '0;
    cmpl1_ready = 1'b0;
    abort1_cmd = 1'b0;
    err_clear1_cmd = 1'b0;
    desc_count = '0;
    sched_mode = RTM_SCHED_EQUAL;
    iter_acc_sum = '0;
    warp_clamped = '0;
    dma_err_channel = '0;
    dma_err_addr = '0;
    dma_err_resp = '0;
    record_clear();
    if (!$value$plusargs("CASES=%s", cases)) cases = "";
    if (cases != "") $display("tb_seq: cases %s", cases);
    do_reset();
    if (case_on("flow")) test_flow_jobs(12);
    if (case_on("validation")) test_validation();
    if (case_on("seq_start")) test_sequence_start();
    if (case_on("early")) test_early_stop(10);
    if (case_on("abort")) test_abort(8);
    if (case_on("axi")) test_axi_error(6);
    if (case_on("deadline")) test_deadline(32);
    if (case_on("nominal")) test_nominal_lengths();
    if (case_on("deadline_end")) test_deadline_end();
    if (case_on("spad")) test_scratchpad();
    if (CHAINS == 2 && case_on("pair_limit")) test_pair_limit();
    if (STRIPED_BUILD) begin
      if (case_on("stripes")) test_stripes();
      if (case_on("stripe_early")) test_stripe_early();
      if (case_on("stripe_deadline")) test_stripe_deadline();
      if (case_on("stripe_faults")) test_stripe_faults();
    end else begin
      $display("test: stripe cases skipped, stripe line %0d is not below LINE_W %0d in this build",
               STRIPE_W, LINE_W);
    end
    if (case_on("x_equal")) test_x_equal();
    if (case_on("x_preempt")) test_x_preempt(12);
    if (case_on("x_deadline_end")) test_x_deadline_end();
    if (case_on("x_flood")) test_x_flood();
    if (case_on("x_repeat")) test_x_repeat();
    if (case_on("x_abort")) test_x_abort();
    if (case_on("x_halt")) test_x_halt();
    if (case_on("x_abort_boundary")) test_x_abort_boundary();
    if (case_on("x_abort_batch")) test_x_abort_batch();
    if (case_on("x_random")) test_x_random(30);
    $display(
        "scenarios: two contexts spill %0d restore %0d preempted jobs %0d batches %0d abort preempted %0d abort in copy %0d halted high %0d abort at boundary %0d abort in batch %0d abort at give-up %0d (equal mode %0d)",
        seen_x_spill, seen_x_restore, seen_x_preempt, seen_x_batch, seen_x_abort_preempted,
        seen_x_abort_copy, seen_x_halted_high, seen_x_abort_boundary, seen_x_batch_abort,
        seen_x_abort_giveup, seen_x_equal_giveup);
    $display(
        "scenarios: saved planes spill du alone %0d spill with saved flow %0d no spill %0d (striped %0d)",
        seen_x_spill_du, seen_x_spill_kept_flow, seen_x_no_spill, seen_x_no_spill_striped);
    $display("scenarios: two contexts, deadline ends without flow after a preemption after PYR %0d after GRAD %0d",
             seen_x_end_after_pyr, seen_x_end_after_grad);
    if (cases == "") begin
      check(seen_x_preempt > 0 && seen_x_batch > 0 && seen_x_abort_preempted > 0 &&
                seen_x_halted_high > 0 && seen_x_abort_boundary == 2 && seen_x_batch_abort == 2 &&
                seen_x_abort_giveup == 2 && seen_x_equal_giveup == 2 &&
                (SPAD_EN == 0 || (seen_x_spill > 0 &&
                seen_x_restore > 0 && seen_x_abort_copy > 0)),
            "every two-context scenario was exercised");
    end
    // First job after a reset is a sequence start
    if (case_on("reset_start")) begin
      job_t job;
      $display("test: first job after a reset");
      do_reset();
      job = base_job();
      job.flags = 2'b00;
      run_job(job, FAULT_NONE, 0);
    end
    $display(
        "scenarios: seq_start %0d early %0d deadline %0d (no flow %0d) abort %0d axi %0d axi_in_abort %0d cap_one %0d zero %0d measured %0d codes %b",
        seen_seq_start, seen_early, seen_deadline, seen_deadline_no_flow, seen_abort, seen_axi,
        seen_axi_in_abort, seen_cap_one, seen_zero, seen_measured, seen_codes);
    $display("scenarios: cap_one_early %0d swapped %0d desc_error %0d", seen_cap_one_early,
             seen_swapped, seen_desc_error);
    $display(
        "scenarios: spad commands %0d spad no fit %0d stripes %0d narrow %0d du2 reads %0d stripe early %0d cap_one %0d zero %0d",
        seen_spad_cmd, seen_spad_no_fit, seen_stripe_pass, seen_narrow_last, seen_du2_read,
        seen_stripe_early_first, seen_stripe_cap_one, seen_stripe_zero);
    $display("scenarios: stripe deadline before GRAD %0d between passes %0d abort %0d axi %0d",
             seen_stripe_dl_grad, seen_stripe_dl_between, seen_stripe_abort, seen_stripe_axi);
    $display(
        "scenarios: divided SOLVE %0d divided SOLVE0 or FINAL %0d undivided %0d divided stripes %0d undivided stripes %0d pair limit %0d nominal checks %0d",
        seen_split_solve, seen_split_joined, seen_unsplit_iter, seen_split_stripe,
        seen_unsplit_stripe, seen_pair_limit, seen_nominal);
    if (CHAINS == 2 && case_on("flow")) begin
      check(seen_split_solve > 0 && seen_split_joined > 0 && seen_unsplit_iter > 0,
            "divided SOLVE, SOLVE0 and FINAL passes and undivided narrow levels");
    end
    if (CHAINS == 2 && STRIPED_BUILD && case_on("stripes")) begin
      check(seen_split_stripe > 0 && seen_unsplit_stripe > 0,
            "divided stripes and undivided narrow stripes");
    end
    if (case_on("deadline")) check(seen_nominal > 0, "nominal lengths were compared");
    $display("scenarios: nominal checks before GRAD %0d SOLVE0 %0d SOLVE of several stripes %0d",
             seen_grad_nominal, seen_solve0_nominal, seen_stripes_nominal);
    $display("scenarios: deadline ends without flow after PYR %0d after GRAD %0d",
             seen_end_after_pyr, seen_end_after_grad);
    if (STRIPED_BUILD && cases == "") check(seen_grad_nominal > 0, "GRAD nominal lengths were compared");
    if (cases == "") begin
      check(
          seen_seq_start > 0 && seen_early > 0 && seen_deadline > 0 &&
            seen_deadline_no_flow > 0 && seen_abort > 0 && seen_axi > 0 && seen_axi_in_abort > 0 &&
            seen_cap_one > 0 && seen_zero > 0 && seen_measured > 0 && seen_cap_one_early > 0 &&
            (TRI_EN == 0 || seen_swapped > 0),
          "every scenario was exercised");
      check(seen_codes[7:1] == ((TRI_EN != 0) ? 7'b1101111 : 7'b1111111),
            "every check code was raised");
    end else begin
      $display(
          "scenarios: the check that every scenario was exercised is not made for a case subset");
    end
    if (case_on("validation")) check(seen_desc_error > 0, "descriptor errors were checked");
    if (case_on("spad")) begin
      if (SPAD_EN != 0)
        check(seen_spad_cmd > 0 && seen_spad_no_fit > 0, "scratchpad placed and refused");
      else check(seen_spad_cmd == 0, "no scratchpad command without the scratchpad");
    end
    if (STRIPED_BUILD && case_on("stripes")) begin
      check(
          seen_stripe_pass > 0 && seen_narrow_last > 0 && seen_du2_read > 0 &&
              seen_stripe_cap_one > 0 && seen_stripe_zero > 0,
          "stripe plans with narrow last stripes, second du plane, caps of 0 and 1");
    end
    if (STRIPED_BUILD && case_on("stripe_early")) begin
      check(seen_stripe_early_first > 0, "early stop after the first striped SOLVE");
    end
    if (STRIPED_BUILD && case_on("stripe_deadline")) begin
      check(seen_stripe_dl_grad > 1 && seen_stripe_dl_between > 0,
            "deadline refused before GRAD and between striped passes");
    end
    if (STRIPED_BUILD && case_on("stripe_faults")) begin
      check(seen_stripe_abort > 0 && seen_stripe_axi > 0, "abort and AXI error inside a stripe");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
