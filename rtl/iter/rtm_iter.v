// Jacobi solver, one or two chains

`include "rtm_widths.vh"

module rtm_iter #(
    parameter integer CHAINS    = 1,
    parameter integer STAGES    = 32,
    parameter integer CHAIN_W   = 960,
    parameter integer IN_DEPTH  = 4,
    parameter integer OUT_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire         pass_start,
    input wire [`RTM_PCFG_W-1:0] pcfg,

    // Up to two pixels a transfer, the first in the low half
    input  wire         s_du_valid,
    output wire         s_du_ready,
    input  wire [ 63:0] s_du_data,
    input  wire         s_du_two,
    // verilator lint_off UNUSEDSIGNAL
    // Input flags are checked by the bound checker, positions come from pcfg
    input  wire         s_du_eol,
    input  wire         s_du_eof,
    // verilator lint_on UNUSEDSIGNAL

    input  wire         s_grad_valid,
    output wire         s_grad_ready,
    input  wire [127:0] s_grad_data,
    input  wire         s_grad_two,
    // verilator lint_off UNUSEDSIGNAL
    input  wire         s_grad_eol,
    input  wire         s_grad_eof,
    // verilator lint_on UNUSEDSIGNAL

    // Records in raster order, or chain 0's core in a split SOLVE pass
    output wire         m_rec_valid,
    input  wire         m_rec_ready,
    output wire [ 95:0] m_rec_data,
    output wire         m_rec_eol,
    output wire         m_rec_eof,

    // Chain 1's core du in a split SOLVE pass
    output wire         m_rec1_valid,
    input  wire         m_rec1_ready,
    output wire [ 31:0] m_rec1_data,
    output wire         m_rec1_eol,
    output wire         m_rec1_eof,

    output wire [47:0] acc_sum,
    output wire        acc_valid
);
  // verilator lint_off UNUSEDPARAM
  // Shared definitions, most of which other units use
  `include "rtm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Match these to rtm_iter_chain
  localparam integer STAGE_LAT = 20;
  localparam integer LEAD = 13;

  localparam integer DIM_W = RTM_DIM_W;
  localparam integer IN_W = RTM_PIX_GRAD_W + RTM_PIX_FLOW_W;

  // Size the pair. A chain's core is at most CORE_MAX columns, so it never
  // takes more than CORE_MAX + STAGES columns.
  localparam integer CORE_MAX = ((CHAIN_W - STAGES) / 8) * 8;
  localparam integer PAIR_W = 2 * CORE_MAX;
  localparam integer CHAIN_LAG = STAGES * (1 + STAGE_LAT) + LEAD;
  localparam integer HALF_LINE = 2 * ((CHAIN_W + 3) / 4);

  // Find the pixels a chain's input must hold so that the joiner of a fused
  // pass cannot deadlock, over every width the pair takes. Chain 0 must hold
  // what the divider writes while the joiner waits for chain 1, and chain 1
  // what it writes while the joiner waits for chain 0. The microarchitecture
  // chapter derives both.
  function integer join_need(input integer chain);
    integer width;
    integer cut;
    integer width0;
    integer begin1;
    integer width1;
    integer rows;
    integer rest;
    integer need;
    begin
      join_need = 0;
      for (width = 9; width <= PAIR_W; width = width + 1) begin
        cut = ((width + 1) / 2 + 7) / 8 * 8;
        width0 = (cut + STAGES < width) ? cut + STAGES : width;
        begin1 = (cut > STAGES) ? cut - STAGES : 0;
        width1 = width - begin1;
        if (chain == 0) begin
          rows = (CHAIN_LAG - 1) / width1;
          rest = (CHAIN_LAG - 1) % width1;
          need = rows * (width0 - width1) - rest - 1 - width0 - OUT_DEPTH +
              ((begin1 + rest + 1 < width0) ? begin1 + rest + 1 : width0);
        end else begin
          rows = (cut - 1 + CHAIN_LAG) / width0;
          rest = (cut - 1 + CHAIN_LAG) % width0;
          need = rows * width1 - (cut - begin1) - OUT_DEPTH - CHAIN_LAG +
              ((rest + 1 > begin1) ? rest + 1 - begin1 : 0);
        end
        if (need > join_need) begin
          join_need = need;
        end
      end
    end
  endfunction

  function integer pair_depth(input integer need);
    integer depth;
    begin
      depth = (need + 16 > HALF_LINE) ? need + 16 : HALF_LINE;
      pair_depth = 2 * ((depth + 1) / 2);
    end
  endfunction

  localparam integer PAIR0_DEPTH = pair_depth(join_need(0));
  localparam integer PAIR1_DEPTH = pair_depth(join_need(1));
  // verilator lint_off UNUSEDPARAM
  // A hard block chain takes its own depth
  localparam integer ROW_DEPTH = CORE_MAX + OUT_DEPTH;
  // verilator lint_on UNUSEDPARAM

  // Refuse a build the pair cannot take
  if (CHAINS != 1 && CHAINS != 2) begin : g_chains_error
    $error("rtm_iter: CHAINS must be 1 or 2");
  end
  if (CHAINS == 2 && CORE_MAX < 8) begin : g_pair_error
    $error("rtm_iter: CHAIN_W must exceed STAGES by at least 8 columns in a two-chain build");
  end

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_SETUP = 2'd1;
  localparam [1:0] MODE_ITER = 2'd2;
  localparam [1:0] MODE_BYPASS = 2'd3;

  // Decode the pass configuration
  // verilator lint_off UNUSEDSIGNAL
  // Coefficients, level and sx0 do not concern the solver
  wire [`RTM_PCFG_W-1:0] pcfg_used = pcfg;
  // verilator lint_on UNUSEDSIGNAL

  wire [2:0] cfg_kind = pcfg_used[RTM_PCFG_KIND_LSB+:3];
  wire [DIM_W-1:0] cfg_width = pcfg_used[RTM_PCFG_WIDTH_LSB+:DIM_W];
  wire [DIM_W-1:0] cfg_height = pcfg_used[RTM_PCFG_HEIGHT_LSB+:DIM_W];
  wire cfg_du_zero = pcfg_used[RTM_PCFG_DU_ZERO_BIT];
  wire cfg_g_read = pcfg_used[RTM_PCFG_G_READ_BIT];
  wire cfg_iterate = (cfg_kind == RTM_PASS_SOLVE0) || (cfg_kind == RTM_PASS_SOLVE) ||
      (cfg_kind == RTM_PASS_FINAL);
  wire cfg_prop = (cfg_kind == RTM_PASS_PROP);
  wire cfg_grad = (cfg_kind == RTM_PASS_GRAD);
  wire cfg_bypass = cfg_prop || cfg_grad;
  wire cfg_striped = pcfg_used[RTM_PCFG_STRIPED_BIT] && cfg_iterate;
  wire [DIM_W-1:0] cfg_core_lo = cfg_striped ? pcfg_used[RTM_PCFG_CORE_LO_LSB+:DIM_W] :
      {DIM_W{1'b0}};
  wire [DIM_W-1:0] cfg_core_hi = cfg_striped ? pcfg_used[RTM_PCFG_CORE_HI_LSB+:DIM_W] :
      cfg_width - 1'b1;
  wire cfg_split = (CHAINS == 2) && pcfg_used[RTM_PCFG_SPLIT_BIT] && cfg_iterate;
  wire [DIM_W-1:0] cfg_cut = pcfg_used[RTM_PCFG_CUT_LSB+:DIM_W];

  reg [1:0] mode_reg;
  reg iterate_reg;
  reg [DIM_W-1:0] width_reg;
  reg [DIM_W-1:0] height_reg;
  reg read_du_reg;
  reg read_g_reg;
  reg [DIM_W-1:0] core_lo_reg;
  reg [DIM_W-1:0] core_hi_reg;
  reg split_reg;
  reg join_reg;
  reg [DIM_W-1:0] cut_reg;

  wire restart = clear | pass_start;
  wire bypass_mode = (mode_reg == MODE_BYPASS);

  // Chain controls, from the build branch below. chain_hold marks the clock
  // in which a chain acts on them and still shows its old outputs.
  wire chain_rst_n;
  wire chain_clear;
  wire chain_restart;
  wire chain_hold;

  // Latch the pass configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      iterate_reg <= 1'b0;
      width_reg   <= {DIM_W{1'b0}};
      height_reg  <= {DIM_W{1'b0}};
      read_du_reg <= 1'b0;
      read_g_reg  <= 1'b0;
      core_lo_reg <= {DIM_W{1'b0}};
      core_hi_reg <= {DIM_W{1'b0}};
      split_reg   <= 1'b0;
      join_reg    <= 1'b0;
      cut_reg     <= {DIM_W{1'b0}};
    end else if (pass_start) begin
      iterate_reg <= cfg_iterate;
      width_reg   <= cfg_width;
      height_reg  <= cfg_height;
      read_du_reg <= (cfg_iterate && (cfg_kind != RTM_PASS_SOLVE0) && !cfg_du_zero) || cfg_prop;
      read_g_reg  <= cfg_iterate || (cfg_prop && cfg_g_read) || cfg_grad;
      core_lo_reg <= cfg_core_lo;
      core_hi_reg <= cfg_core_hi;
      split_reg   <= cfg_split;
      join_reg    <= cfg_split && (cfg_kind != RTM_PASS_SOLVE);
      cut_reg     <= cfg_cut;
    end
  end

  // Chain starts and state, from the build branch below
  wire start0;
  wire start1;
  wire setup_done;
  wire [DIM_W-1:0] start0_width;
  wire [DIM_W-1:0] start0_height;
  wire [DIM_W-1:0] start0_core_lo;
  wire [DIM_W-1:0] start0_core_hi;
  wire busy0;
  wire busy1;

  // Writes into the chain queues and their room, first and second pixel
  // verilator lint_off UNUSEDSIGNAL
  // The bound checker reads these
  wire [1:0] push0;
  wire [1:0] push1;
  wire [1:0] room0;
  wire [1:0] room1;
  // verilator lint_on UNUSEDSIGNAL

  // Divide the input. Count the frame in transfers so the pass reads exactly
  // one frame, and write each pixel into every queue that needs it.
  reg [DIM_W-1:0] take_col_reg;
  reg [DIM_W-1:0] take_row_reg;
  reg take_done_reg;

  wire take_mode = (mode_reg == MODE_ITER) || bypass_mode;
  wire take_open = take_mode & ~take_done_reg;
  wire du_ok = ~read_du_reg | s_du_valid;
  wire g_ok = ~read_g_reg | s_grad_valid;
  wire room_ok;
  wire two;
  wire take_col_last;
  wire take_last = take_col_last && (take_row_reg == height_reg - 1'b1);
  wire take = take_open & du_ok & g_ok & room_ok;

  assign s_du_ready = take_open & read_du_reg & g_ok & room_ok;
  assign s_grad_ready = take_open & read_g_reg & du_ok & room_ok;

  wire [IN_W-1:0] pixel0 = {
    read_g_reg ? s_grad_data[RTM_PIX_GRAD_W-1:0] : {RTM_PIX_GRAD_W{1'b0}},
    read_du_reg ? s_du_data[RTM_PIX_FLOW_W-1:0] : {RTM_PIX_FLOW_W{1'b0}}
  };
  wire [IN_W-1:0] pixel1 = {
    read_g_reg ? s_grad_data[2*RTM_PIX_GRAD_W-1:RTM_PIX_GRAD_W] : {RTM_PIX_GRAD_W{1'b0}},
    read_du_reg ? s_du_data[2*RTM_PIX_FLOW_W-1:RTM_PIX_FLOW_W] : {RTM_PIX_FLOW_W{1'b0}}
  };

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      take_col_reg  <= {DIM_W{1'b0}};
      take_row_reg  <= {DIM_W{1'b0}};
      take_done_reg <= 1'b0;
    end else if (take) begin
      if (take_col_last) begin
        take_col_reg <= {DIM_W{1'b0}};
        take_row_reg <= take_row_reg + 1'b1;
      end else begin
        take_col_reg <= take_col_reg + {{(DIM_W - 2) {1'b0}}, two, ~two};
      end
      if (take_last) begin
        take_done_reg <= 1'b1;
      end
    end
  end

  // Chain 0 and the bypass queue
  wire c0_s_valid;
  wire c0_s_ready;
  wire [IN_W-1:0] c0_s_data;
  wire c0_m_valid;
  wire c0_m_ready;
  wire [RTM_REC_W-1:0] c0_m_data;
  wire c0_m_eol;
  wire c0_m_eof;
  wire [RTM_ACC_W-1:0] c0_acc_sum;
  wire c0_acc_valid;

  wire bypass_valid;
  wire bypass_ready;
  wire [IN_W-1:0] bypass_data;
  wire bypass_pop = bypass_valid & bypass_ready;

  // Chain 1
  wire c1_s_valid;
  wire c1_m_valid;
  wire c1_m_ready;
  wire [RTM_REC_W-1:0] c1_m_data;
  wire c1_m_eol;
  wire c1_m_eof;

  // The layout build places the chain as a hard block, which takes no
  // parameters
`ifdef RTM_ITER_CHAIN_BLOCK
`define RTM_ITER_CHAIN_PARAMS(depth)
`else
`define RTM_ITER_CHAIN_PARAMS(depth) \
    #(.STAGES(STAGES), .CHAIN_W(CHAIN_W), .IN_DEPTH(IN_DEPTH), .OUT_DEPTH(depth))
`endif

  rtm_iter_chain `RTM_ITER_CHAIN_PARAMS((CHAINS == 2) ? ROW_DEPTH : OUT_DEPTH) u_chain0 (
      .clk        (clk),
      .rst_n      (chain_rst_n),
      .clear      (chain_clear),
      .restart    (chain_restart),
      .start      (start0),
      .cfg_width  (start0_width),
      .cfg_height (start0_height),
      .cfg_core_lo(start0_core_lo),
      .cfg_core_hi(start0_core_hi),
      .s_valid    (c0_s_valid),
      .s_ready    (c0_s_ready),
      .s_data     (c0_s_data),
      .m_valid    (c0_m_valid),
      .m_ready    (c0_m_ready),
      .m_data     (c0_m_data),
      .m_eol      (c0_m_eol),
      .m_eof      (c0_m_eof),
      .acc_sum    (c0_acc_sum),
      .acc_valid  (c0_acc_valid),
      .busy       (busy0)
  );

  // Count the bypass records
  reg [DIM_W-1:0] bypass_col_reg;
  reg [DIM_W-1:0] bypass_row_reg;

  wire bypass_col_last = (bypass_col_reg == width_reg - 1'b1);
  wire bypass_last = bypass_col_last && (bypass_row_reg == height_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      bypass_col_reg <= {DIM_W{1'b0}};
      bypass_row_reg <= {DIM_W{1'b0}};
    end else if (bypass_pop) begin
      if (bypass_col_last) begin
        bypass_col_reg <= {DIM_W{1'b0}};
        bypass_row_reg <= bypass_row_reg + 1'b1;
      end else begin
        bypass_col_reg <= bypass_col_reg + 1'b1;
      end
    end
  end

  // Follow the pass mode
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      mode_reg <= MODE_IDLE;
    end else if (pass_start) begin
      if (CHAINS == 1) begin
        mode_reg <= cfg_iterate ? MODE_ITER : cfg_bypass ? MODE_BYPASS : MODE_IDLE;
      end else begin
        mode_reg <= (cfg_iterate || cfg_bypass) ? MODE_SETUP : MODE_IDLE;
      end
    end else begin
      case (mode_reg)
        MODE_SETUP: begin
          if (setup_done) begin
            mode_reg <= iterate_reg ? MODE_ITER : MODE_BYPASS;
          end
        end
        MODE_ITER: begin
          if (!busy0 && !busy1) begin
            mode_reg <= MODE_IDLE;
          end
        end
        MODE_BYPASS: begin
          if (bypass_pop && bypass_last) begin
            mode_reg <= MODE_IDLE;
          end
        end
        default: begin
          mode_reg <= MODE_IDLE;
        end
      endcase
    end
  end

  // Join the lanes. In a fused split pass each row takes chain 0's core and
  // then chain 1's, the row flags coming from chain 1.
  reg join_sel_reg;

  wire take1 = join_reg & join_sel_reg;
  wire c0_pop = c0_m_valid & c0_m_ready;
  wire c1_pop = c1_m_valid & c1_m_ready;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      join_sel_reg <= 1'b0;
    end else if (join_reg) begin
      if (!join_sel_reg && c0_pop && c0_m_eol) begin
        join_sel_reg <= 1'b1;
      end else if (join_sel_reg && c1_pop && c1_m_eol) begin
        join_sel_reg <= 1'b0;
      end
    end
  end

  wire lane1 = split_reg & ~join_reg;

  // Offer the records to the output stage. Nothing is taken from a chain in
  // its hold clock, because what it shows then belongs to the state before.
  wire join_ready;
  wire lane1_ready;
  wire c0_live = c0_m_valid & ~chain_hold;
  wire c1_live = c1_m_valid & ~chain_hold;

  wire join_valid = bypass_mode ? bypass_valid : take1 ? c1_live : c0_live;
  wire [RTM_REC_W-1:0] join_data = bypass_mode ? bypass_data : take1 ? c1_m_data : c0_m_data;
  wire join_eol = bypass_mode ? bypass_col_last : join_reg ? (join_sel_reg & c1_m_eol) : c0_m_eol;
  wire join_eof = bypass_mode ? bypass_last : join_reg ? (join_sel_reg & c1_m_eof) : c0_m_eof;
  assign bypass_ready = bypass_mode & join_ready;
  assign c0_m_ready = ~chain_hold & ~bypass_mode & ~take1 & join_ready;
  assign c1_m_ready = ~chain_hold & (take1 ? join_ready : (lane1 & lane1_ready));

  wire lane1_valid = lane1 & c1_live;

  generate
    if (CHAINS == 1) begin : g_one

      // Wire the chain and the records to the ports
      assign chain_rst_n = rst_n;
      assign chain_clear = clear;
      assign chain_restart = restart;
      assign chain_hold = 1'b0;

      assign join_ready = m_rec_ready;
      assign lane1_ready = m_rec1_ready;
      assign m_rec_valid = join_valid;
      assign m_rec_data = join_data;
      assign m_rec_eol = join_eol;
      assign m_rec_eof = join_eof;
      assign m_rec1_valid = lane1_valid;
      assign m_rec1_data = c1_m_data[RTM_PIX_FLOW_W-1:0];
      assign m_rec1_eol = c1_m_eol;
      assign m_rec1_eof = c1_m_eof;

      // Start the chain with the pass, on the whole width
      assign start0 = pass_start & cfg_iterate;
      assign start1 = 1'b0;
      assign setup_done = 1'b0;
      assign start0_width = cfg_width;
      assign start0_height = cfg_height;
      assign start0_core_lo = cfg_core_lo;
      assign start0_core_hi = cfg_core_hi;
      assign busy1 = 1'b0;

      // Take one pixel a transfer into the chain or the bypass queue
      wire bypass_s_ready;
      // verilator lint_off UNUSEDSIGNAL
      wire [2:0] bypass_count;
      // The second halves, the second chain and the split fields are not used
      wire second_unused = ^{s_du_data[63:32], s_du_two, s_grad_data[127:64], s_grad_two,
                             m_rec1_ready, c1_m_ready, c1_s_valid, start1, pixel1,
                             core_lo_reg, core_hi_reg, cut_reg};
      // verilator lint_on UNUSEDSIGNAL

      assign two = 1'b0;
      assign take_col_last = (take_col_reg == width_reg - 1'b1);
      assign room_ok = bypass_mode ? bypass_s_ready : c0_s_ready;
      assign c0_s_valid = take & ~bypass_mode;
      assign c0_s_data = pixel0;
      assign push0 = {1'b0, c0_s_valid};
      assign push1 = 2'b00;
      assign room0 = {1'b0, c0_s_ready};
      assign room1 = 2'b00;

      rtm_fifo #(
          .DATA_W(IN_W),
          .DEPTH (IN_DEPTH)
      ) u_bypass_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (clear),
          .s_valid(take & bypass_mode),
          .s_ready(bypass_s_ready),
          .s_data (pixel0),
          .m_valid(bypass_valid),
          .m_ready(bypass_ready),
          .m_data (bypass_data),
          .count  (bypass_count)
      );

      assign c1_s_valid = 1'b0;
      assign c1_m_valid = 1'b0;
      assign c1_m_data = {RTM_REC_W{1'b0}};
      assign c1_m_eol = 1'b0;
      assign c1_m_eof = 1'b0;

      assign acc_sum = c0_acc_sum;
      assign acc_valid = c0_acc_valid;

    end else begin : g_two

      // Register the chain controls. No port may reach a chain pin through
      // logic of this unit, so the chains act one clock late.
      reg chain_rst_n_reg;
      reg chain_clear_reg;
      reg chain_restart_reg;

      always @(posedge clk) begin
        chain_rst_n_reg   <= rst_n;
        chain_clear_reg   <= clear;
        chain_restart_reg <= restart;
      end

      assign chain_rst_n = chain_rst_n_reg;
      assign chain_clear = chain_clear_reg;
      assign chain_restart = chain_restart_reg;
      assign chain_hold = ~chain_rst_n_reg | chain_restart_reg;

      // Register both record outputs
      // verilator lint_off UNUSEDSIGNAL
      wire [1:0] rec_count;
      wire [1:0] rec1_count;
      // verilator lint_on UNUSEDSIGNAL

      rtm_fifo #(
          .DATA_W(RTM_REC_W + 2),
          .DEPTH (2)
      ) u_rec_slice (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (restart),
          .s_valid(join_valid),
          .s_ready(join_ready),
          .s_data ({join_eof, join_eol, join_data}),
          .m_valid(m_rec_valid),
          .m_ready(m_rec_ready),
          .m_data ({m_rec_eof, m_rec_eol, m_rec_data}),
          .count  (rec_count)
      );

      rtm_fifo #(
          .DATA_W(RTM_PIX_FLOW_W + 2),
          .DEPTH (2)
      ) u_rec1_slice (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (restart),
          .s_valid(lane1_valid),
          .s_ready(lane1_ready),
          .s_data ({c1_m_eof, c1_m_eol, c1_m_data[RTM_PIX_FLOW_W-1:0]}),
          .m_valid(m_rec1_valid),
          .m_ready(m_rec1_ready),
          .m_data ({m_rec1_eof, m_rec1_eol, m_rec1_data}),
          .count  (rec1_count)
      );

      // Derive the column ranges over three clocks after the pass start.
      // Chain 0 takes [0, e0) and chain 1 [b1, W), each with its core.
      reg [3:0] setup_reg;
      reg [DIM_W:0] cut_plus_reg;
      reg [DIM_W:0] cut_minus_reg;
      reg [DIM_W-1:0] cut_less_reg;
      reg [DIM_W-1:0] last_reg;
      reg [DIM_W-1:0] last_pair_reg;
      reg [DIM_W-1:0] end0_reg;
      reg [DIM_W-1:0] begin1_reg;
      reg [DIM_W-1:0] core0_hi_reg;
      reg [DIM_W-1:0] core1_from_reg;
      reg [DIM_W-1:0] end0_less_reg;
      reg [DIM_W-1:0] begin1_less_reg;
      reg [DIM_W-1:0] width1_reg;
      reg [DIM_W-1:0] core1_lo_reg;
      reg [DIM_W-1:0] core1_hi_reg;

      localparam [DIM_W:0] STAGES_W = STAGES[DIM_W:0];

      always @(posedge clk) begin
        if (!rst_n || restart) begin
          setup_reg <= {3'd0, pass_start && (cfg_iterate || cfg_bypass)};
        end else begin
          setup_reg <= {setup_reg[2:0], 1'b0};
        end
      end

      // Add and subtract the stage count at the cut
      always @(posedge clk) begin
        cut_plus_reg  <= {1'b0, cut_reg} + STAGES_W;
        cut_minus_reg <= {1'b0, cut_reg} - STAGES_W;
        cut_less_reg  <= cut_reg - 1'b1;
        last_reg      <= width_reg - 1'b1;
        last_pair_reg <= width_reg - {{(DIM_W - 2) {1'b0}}, 2'd2};
      end

      // Clamp the ranges to the frame and the cores to the ranges
      always @(posedge clk) begin
        end0_reg <= (!split_reg || cut_plus_reg >= {1'b0, width_reg}) ? width_reg :
            cut_plus_reg[DIM_W-1:0];
        begin1_reg <= (!split_reg || cut_minus_reg[DIM_W]) ? {DIM_W{1'b0}} :
            cut_minus_reg[DIM_W-1:0];
        core0_hi_reg <= (split_reg && core_hi_reg > cut_less_reg) ? cut_less_reg : core_hi_reg;
        core1_from_reg <= (core_lo_reg > cut_reg) ? core_lo_reg : cut_reg;
      end

      // Move chain 1's range to its own columns
      always @(posedge clk) begin
        end0_less_reg   <= end0_reg - 1'b1;
        begin1_less_reg <= (begin1_reg == {DIM_W{1'b0}}) ? {DIM_W{1'b0}} : begin1_reg - 1'b1;
        width1_reg      <= width_reg - begin1_reg;
        core1_lo_reg    <= core1_from_reg - begin1_reg;
        core1_hi_reg    <= core_hi_reg - begin1_reg;
      end

      assign setup_done = setup_reg[3];
      assign start0 = setup_reg[3] & iterate_reg;
      assign start1 = setup_reg[3] & split_reg;
      assign start0_width = end0_reg;
      assign start0_height = height_reg;
      assign start0_core_lo = core_lo_reg;
      assign start0_core_hi = core0_hi_reg;

      // Find the chains of both pixels. Chain 0 takes a prefix of the row and
      // chain 1 a suffix, so only chain 1 can take the second pixel alone.
      wire to0_first = (take_col_reg < end0_reg);
      wire to0_second = (take_col_reg < end0_less_reg);
      wire to1_first = split_reg && (take_col_reg >= begin1_reg);
      wire to1_second = split_reg && (take_col_reg >= begin1_less_reg);

      // Ask each queue for room for the pixels it may take, whether the
      // transfer holds one or two, so that ready does not wait on the data
      wire p0_room_one;
      wire p0_room_two;
      wire p1_room_one;
      wire p1_room_two;
      wire ok0 = !to0_first || (to0_second ? p0_room_two : p0_room_one);
      wire ok1 = !to1_second || (to1_first ? p1_room_two : p1_room_one);

      assign two = read_g_reg ? s_grad_two : s_du_two;
      assign take_col_last = two ? (take_col_reg == last_pair_reg) : (take_col_reg == last_reg);
      assign room_ok = ok0 & ok1;
      assign push0 = {take & two & to0_second, take & to0_first};
      assign push1 = {take & two & to1_first, take & (to1_first | (two & to1_second))};
      assign room0 = {p0_room_two, p0_room_one};
      assign room1 = {p1_room_two, p1_room_one};

      // Queue chain 0's pixels, which feed the bypass in PROP and GRAD
      wire p0_m_valid;
      wire p0_m_ready;
      wire [IN_W-1:0] p0_m_data;

      rtm_iter_pair_fifo #(
          .DATA_W(IN_W),
          .DEPTH (PAIR0_DEPTH)
      ) u_pair0 (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .s_first      (push0[0]),
          .s_second     (push0[1]),
          .s_first_data (pixel0),
          .s_second_data(pixel1),
          .s_room_one   (p0_room_one),
          .s_room_two   (p0_room_two),
          .m_valid      (p0_m_valid),
          .m_ready      (p0_m_ready),
          .m_data       (p0_m_data)
      );

      assign c0_s_valid = p0_m_valid & ~bypass_mode;
      assign c0_s_data = p0_m_data;
      assign p0_m_ready = bypass_mode ? bypass_ready : c0_s_ready;
      assign bypass_valid = p0_m_valid & bypass_mode;
      assign bypass_data = p0_m_data;

      // Queue chain 1's pixels
      wire p1_m_valid;
      wire p1_m_ready;
      wire [IN_W-1:0] p1_m_data;

      rtm_iter_pair_fifo #(
          .DATA_W(IN_W),
          .DEPTH (PAIR1_DEPTH)
      ) u_pair1 (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .s_first      (push1[0]),
          .s_second     (push1[1]),
          .s_first_data (to1_first ? pixel0 : pixel1),
          .s_second_data(pixel1),
          .s_room_one   (p1_room_one),
          .s_room_two   (p1_room_two),
          .m_valid      (p1_m_valid),
          .m_ready      (p1_m_ready),
          .m_data       (p1_m_data)
      );

      wire [RTM_ACC_W-1:0] c1_acc_sum;
      wire c1_acc_valid;

      assign c1_s_valid = p1_m_valid;

      rtm_iter_chain `RTM_ITER_CHAIN_PARAMS(OUT_DEPTH) u_chain1 (
          .clk        (clk),
          .rst_n      (chain_rst_n),
          .clear      (chain_clear),
          .restart    (chain_restart),
          .start      (start1),
          .cfg_width  (width1_reg),
          .cfg_height (height_reg),
          .cfg_core_lo(core1_lo_reg),
          .cfg_core_hi(core1_hi_reg),
          .s_valid    (c1_s_valid),
          .s_ready    (p1_m_ready),
          .s_data     (p1_m_data),
          .m_valid    (c1_m_valid),
          .m_ready    (c1_m_ready),
          .m_data     (c1_m_data),
          .m_eol      (c1_m_eol),
          .m_eof      (c1_m_eof),
          .acc_sum    (c1_acc_sum),
          .acc_valid  (c1_acc_valid),
          .busy       (busy1)
      );

      // Add the two sums once both chains have finished, the upper half one
      // clock behind the carry of the lower. A chain still shows the sum of
      // the pass before in its hold clock, which must not count.
      wire [RTM_ACC_W-1:0] c1_part = split_reg ? c1_acc_sum : {RTM_ACC_W{1'b0}};
      wire both_done = ~chain_hold & c0_acc_valid & (c1_acc_valid | ~split_reg);
      reg [32:0] total_lo_reg;
      reg [RTM_ACC_W-33:0] total_hi_reg;
      reg [1:0] total_valid_reg;

      always @(posedge clk) begin
        total_lo_reg <= {1'b0, c0_acc_sum[31:0]} + {1'b0, c1_part[31:0]};
        total_hi_reg <= c0_acc_sum[RTM_ACC_W-1:32] + c1_part[RTM_ACC_W-1:32] +
            {{(RTM_ACC_W - 33) {1'b0}}, total_lo_reg[32]};
      end

      always @(posedge clk) begin
        if (!rst_n || restart) begin
          total_valid_reg <= 2'd0;
        end else begin
          total_valid_reg <= {total_valid_reg[0], both_done};
        end
      end

      assign acc_sum = {total_hi_reg, total_lo_reg[31:0]};
      assign acc_valid = total_valid_reg[1];

    end
  endgenerate
`undef RTM_ITER_CHAIN_PARAMS

endmodule
