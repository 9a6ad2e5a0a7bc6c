// Rotuma-OFA job and pass sequencer

`include "rtm_widths.vh"

module rtm_seq #(
    parameter integer STAGES   = 32,
    parameter integer LINE_W   = 960,
    parameter integer CHAINS   = 1,
    parameter integer CHAIN_W  = 960,
    parameter integer SPAD_EN  = 1,
    parameter integer SPAD_KIB = 512,
    parameter integer POST_EN  = 1,
    parameter integer TRI_EN   = 1
) (
    input wire clk,
    input wire rst_n,

    // Descriptors and completion records, context c at slice c
    input  wire [   1:0] s_desc_valid,
    output wire [   1:0] s_desc_ready,
    input  wire [`RTM_NUM_CTX*`RTM_DESC_W-1:0] s_desc_data,
    input  wire [   7:0] desc_count,
    output wire [   1:0] m_cmpl_valid,
    input  wire [   1:0] m_cmpl_ready,
    output wire [`RTM_NUM_CTX*`RTM_CMPL_W-1:0] m_cmpl_data,

    // Commands and status per context
    input  wire [ 1:0] abort_cmd,
    input  wire [ 1:0] err_clear_cmd,
    input  wire [ 1:0] sched_mode,
    output wire [ 1:0] busy,
    output wire [ 1:0] halted,
    output wire [ 1:0] aborting,
    output wire [ 1:0] preempted,
    output wire [ 1:0] saved,
    output wire [ 1:0] drained,
    output wire        gdrained,
    output wire        running,
    output wire        run_ctx,
    output wire [ 1:0] mode,
    output wire [ 1:0] err_valid,
    output wire [15:0] err_code,
    output wire [ 7:0] err_channel,
    output wire [ 3:0] err_resp,
    output wire [63:0] err_addr,

    // DMA programming
    output wire        ch_cmd_valid,
    output wire [ 3:0] ch_cmd_channel,
    output wire [31:0] ch_cmd_base,
    output wire [15:0] ch_cmd_row_bytes,
    output wire [11:0] ch_cmd_rows,
    output wire [31:0] ch_cmd_stride,
    output wire        ch_cmd_target,
    input  wire [10:0] ch_busy,
    output wire        dma_abort,
    output wire        dma_clear,
    output wire        dma_count_clear,
    output wire        dma_copy,
    input  wire        dma_drained,
    input  wire        dma_err_valid,
    input  wire [ 3:0] dma_err_channel,
    input  wire [31:0] dma_err_addr,
    input  wire [ 1:0] dma_err_resp,
    input  wire [31:0] dma_rd_bytes,
    input  wire [31:0] dma_wr_bytes,
    output wire [15:0] dma_attr,

    // Datapath control
    output wire [`RTM_PCFG_W-1:0] pcfg,
    output wire         pass_start,
    output wire         dp_clear,
    output wire         route_rd0_pyr,
    output wire         route_g_mem,
    input  wire [ 47:0] iter_acc_sum,
    input  wire         iter_acc_valid,
    input  wire [ 31:0] warp_clamped
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */


  // Stripe line of the build: the pair's width limit with two chains
  localparam integer PAIR_W = 2 * (((CHAIN_W - STAGES) / 8) * 8);
  localparam integer STRIPE_W = (CHAINS == 2) ? PAIR_W : CHAIN_W;
  localparam integer STRIPE_CORE = STRIPE_W - 2 * STAGES;
  localparam STRIPE_FITS = (STRIPE_CORE > 0) && (STRIPE_CORE % 8 == 0) && (STAGES % 8 == 0);

  // Refuse a build the column division or the stripes cannot serve
  if (CHAINS != 1 && CHAINS != 2) begin : g_chains_error
    $error("rtm_seq: CHAINS must be 1 or 2");
  end
  if (CHAINS == 2 && (PAIR_W < 16 || CHAIN_W < STAGES + 8)) begin : g_pair_error
    $error("rtm_seq: two chains need CHAIN_W of at least STAGES + 8 and a pair of 16 columns");
  end
  // A two-chain build whose stripes would not fit takes levels up to the
  // pair's width only, and the descriptor check refuses wider ones
  if (CHAINS == 1 && LINE_W > STRIPE_W && !STRIPE_FITS) begin : g_stripe_error
    $error("rtm_seq: a striping build needs a stripe core and STAGES in multiples of 8 columns");
  end

  // Engine grant
  wire [1:0] offer;
  wire [1:0] yield_cmd;
  wire [1:0] take;
  wire [1:0] at_bound;
  wire [1:0] yielded;
  wire [1:0] launch_pass;
  // Image state read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] image_live;
  wire [1:0] restore;
  /* verilator lint_on UNUSEDSIGNAL */

  rtm_seq_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .sched_mode (sched_mode),
      .desc_valid (s_desc_valid),
      .desc_count (desc_count),
      .halted     (halted),
      .busy       (busy),
      .preempted  (preempted),
      .abort_cmd  (abort_cmd),
      .take       (take),
      .at_bound   (at_bound),
      .yielded    (yielded),
      .launch_pass(launch_pass),
      .offer      (offer),
      .yield_cmd  (yield_cmd),
      .run_ctx    (run_ctx),
      .mode       (mode)
  );

  // One job state per context
  wire [1:0] ctx_cmd_valid;
  wire [3:0] ctx_cmd_channel[0:1];
  wire [31:0] ctx_cmd_base[0:1];
  wire [15:0] ctx_cmd_row_bytes[0:1];
  wire [11:0] ctx_cmd_rows[0:1];
  wire [31:0] ctx_cmd_stride[0:1];
  wire [1:0] ctx_cmd_target;
  wire [15:0] ctx_attr[0:1];
  wire [1:0] layout_start;
  wire [1:0] pcfg_load;
  wire [1:0] launch;
  wire [1:0] copy;
  wire [1:0] clear;
  wire [1:0] cancel;
  wire [RTM_SETUP_W-1:0] pass_setup[0:RTM_NUM_CTX-1];

  genvar c;
  generate
    for (c = 0; c < RTM_NUM_CTX; c = c + 1) begin : g_ctx
      wire owner = (run_ctx == c[0]);

      rtm_seq_ctx #(
          .STAGES  (STAGES),
          .LINE_W  (LINE_W),
          .CHAINS  (CHAINS),
          .STRIPE_W(STRIPE_W),
          .SPAD_EN (SPAD_EN),
          .SPAD_KIB(SPAD_KIB),
          .POST_EN (POST_EN),
          .TRI_EN  (TRI_EN)
      ) u_ctx (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_desc_valid    (s_desc_valid[c]),
          .s_desc_ready    (s_desc_ready[c]),
          .s_desc_data     (s_desc_data[c*RTM_DESC_W+:RTM_DESC_W]),
          .m_cmpl_valid    (m_cmpl_valid[c]),
          .m_cmpl_ready    (m_cmpl_ready[c]),
          .m_cmpl_data     (m_cmpl_data[c*RTM_CMPL_W+:RTM_CMPL_W]),
          .abort_cmd       (abort_cmd[c]),
          .err_clear_cmd   (err_clear_cmd[c]),
          .busy            (busy[c]),
          .halted          (halted[c]),
          .aborting        (aborting[c]),
          .err_valid       (err_valid[c]),
          .err_code        (err_code[c*8+:8]),
          .err_channel     (err_channel[c*4+:4]),
          .err_resp        (err_resp[c*2+:2]),
          .err_addr        (err_addr[c*32+:32]),
          .offer           (offer[c]),
          .yield_cmd       (yield_cmd[c]),
          .take            (take[c]),
          .at_bound        (at_bound[c]),
          .yielded         (yielded[c]),
          .preempted       (preempted[c]),
          .saved           (saved[c]),
          .image_live      (image_live[c]),
          .restore         (restore[c]),
          .ch_cmd_valid    (ctx_cmd_valid[c]),
          .ch_cmd_channel  (ctx_cmd_channel[c]),
          .ch_cmd_base     (ctx_cmd_base[c]),
          .ch_cmd_row_bytes(ctx_cmd_row_bytes[c]),
          .ch_cmd_rows     (ctx_cmd_rows[c]),
          .ch_cmd_stride   (ctx_cmd_stride[c]),
          .ch_cmd_target   (ctx_cmd_target[c]),
          .ch_busy         (ch_busy),
          .dma_drained     (dma_drained),
          .dma_err_valid   (dma_err_valid && owner),
          .dma_err_channel (dma_err_channel),
          .dma_err_addr    (dma_err_addr),
          .dma_err_resp    (dma_err_resp),
          .dma_rd_bytes    (dma_rd_bytes),
          .dma_wr_bytes    (dma_wr_bytes),
          .attr            (ctx_attr[c]),
          .iter_acc_sum    (iter_acc_sum),
          .iter_acc_valid  (iter_acc_valid && owner),
          .warp_clamped    (warp_clamped),
          .layout_start    (layout_start[c]),
          .pcfg_load       (pcfg_load[c]),
          .launch          (launch[c]),
          .launch_pass     (launch_pass[c]),
          .copy            (copy[c]),
          .clear           (clear[c]),
          .cancel          (cancel[c]),
          .pass_setup      (pass_setup[c])
      );

      // A context has nothing outstanding unless it holds the engine
      assign drained[c] = dma_drained || !owner;
    end
  endgenerate

  // Select the context that holds the engine
  wire [RTM_SETUP_W-1:0] setup = pass_setup[run_ctx];

  wire [2:0] kind = setup[RTM_SETUP_KIND_LSB+:3];
  wire [2:0] level = setup[RTM_SETUP_LEVEL_LSB+:3];
  wire [2:0] nlevels = setup[RTM_SETUP_NLEVELS_LSB+:3];
  wire tri_mode = setup[RTM_SETUP_TRI_BIT];
  wire [11:0] width = setup[RTM_SETUP_WIDTH_LSB+:12];
  wire [11:0] height = setup[RTM_SETUP_HEIGHT_LSB+:12];
  wire [11:0] w_here = setup[RTM_SETUP_W_HERE_LSB+:12];
  wire [11:0] h_here = setup[RTM_SETUP_H_HERE_LSB+:12];
  wire stripe_pass = setup[RTM_SETUP_STRIPE_BIT];
  wire du_skip = setup[RTM_SETUP_DU_SKIP_BIT];
  wire [11:0] window_read_start = setup[RTM_SETUP_READ_START_LSB+:12];
  wire [11:0] window_read_width = setup[RTM_SETUP_READ_W_LSB+:12];
  wire [11:0] window_core_width = setup[RTM_SETUP_CORE_W_LSB+:12];
  wire [11:0] window_core_lo = setup[RTM_SETUP_CORE_LO_LSB+:12];
  wire [11:0] window_core_hi = setup[RTM_SETUP_CORE_HI_LSB+:12];
  wire split = setup[RTM_SETUP_SPLIT_BIT];
  wire [11:0] cut = setup[RTM_SETUP_CUT_LSB+:12];
  wire [8:0] k0 = setup[RTM_SETUP_K0_LSB+:9];
  wire [7:0] k1 = setup[RTM_SETUP_K1_LSB+:8];
  wire [7:0] k2 = setup[RTM_SETUP_K2_LSB+:8];
  wire [15:0] p0 = setup[RTM_SETUP_P0_LSB+:16];
  wire [15:0] p1 = setup[RTM_SETUP_P1_LSB+:16];
  wire [15:0] d1 = setup[RTM_SETUP_D1_LSB+:16];
  wire [15:0] alpha2 = setup[RTM_SETUP_ALPHA2_LSB+:16];
  wire [15:0] gain = setup[RTM_SETUP_GAIN_LSB+:16];

  // Refuse a build whose packed fields do not fill their buses
  if (!RTM_WIDTHS_OK) begin : g_width_error
    $error("rtm_seq: a packed bus of rtm_widths.vh does not match its fields in rtm_defs.vh");
  end

  wire run_layout_start = layout_start[run_ctx];
  wire run_pcfg_load = pcfg_load[run_ctx];
  wire run_launch = launch[run_ctx];
  wire run_copy = copy[run_ctx];
  wire run_clear = clear[run_ctx];
  wire run_cancel = cancel[run_ctx];

  // Forward the channel commands of the owner
  assign ch_cmd_valid = ctx_cmd_valid[run_ctx];
  assign ch_cmd_channel = ctx_cmd_channel[run_ctx];
  assign ch_cmd_base = ctx_cmd_base[run_ctx];
  assign ch_cmd_row_bytes = ctx_cmd_row_bytes[run_ctx];
  assign ch_cmd_rows = ctx_cmd_rows[run_ctx];
  assign ch_cmd_stride = ctx_cmd_stride[run_ctx];
  assign ch_cmd_target = ctx_cmd_target[run_ctx];
  assign dma_attr = ctx_attr[run_ctx];
  assign dma_copy = run_copy;

  // Drive the pass configuration and the control pulses
  rtm_seq_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (run_layout_start),
      .load           (run_pcfg_load),
      .launch         (run_launch),
      .copy           (run_copy),
      .clear          (run_clear),
      .cancel         (run_cancel),
      .kind           (kind),
      .level          (level),
      .nlevels        (nlevels),
      .tri_mode       (tri_mode),
      .width          (width),
      .height         (height),
      .level_width    (w_here),
      .level_height   (h_here),
      .stripe         (stripe_pass),
      .du_skip        (du_skip),
      .read_start     (window_read_start),
      .read_width     (window_read_width),
      .core_width     (window_core_width),
      .core_lo        (window_core_lo),
      .core_hi        (window_core_hi),
      .split          (split),
      .cut            (cut),
      .k0             (k0),
      .k1             (k1),
      .k2             (k2),
      .p0             (p0),
      .p1             (p1),
      .d1             (d1),
      .alpha2         (alpha2),
      .gain           (gain),
      .pcfg           (pcfg),
      .route_rd0_pyr  (route_rd0_pyr),
      .route_g_mem    (route_g_mem),
      .pass_start     (pass_start),
      .dp_clear       (dp_clear),
      .dma_abort      (dma_abort),
      .dma_clear      (dma_clear),
      .dma_count_clear(dma_count_clear)
  );

  assign gdrained = !busy[0] && !busy[1] && dma_drained;
  assign running  = busy[run_ctx] && !preempted[run_ctx];

endmodule
