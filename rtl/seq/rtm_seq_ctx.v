// Sequencer job state of one context

`include "rtm_widths.vh"

module rtm_seq_ctx #(
    parameter integer STAGES   = 32,
    parameter integer LINE_W   = 960,
    parameter integer CHAINS   = 1,
    parameter integer STRIPE_W = 960,
    parameter integer SPAD_EN  = 1,
    parameter integer SPAD_KIB = 512,
    parameter integer POST_EN  = 1,
    parameter integer TRI_EN   = 1
) (
    input wire clk,
    input wire rst_n,

    // Descriptors and completion records
    input  wire         s_desc_valid,
    output wire         s_desc_ready,
    input  wire [`RTM_DESC_W-1:0] s_desc_data,
    output wire         m_cmpl_valid,
    input  wire         m_cmpl_ready,
    output wire [`RTM_CMPL_W-1:0] m_cmpl_data,

    // Commands and status
    input  wire        abort_cmd,
    input  wire        err_clear_cmd,
    output wire        busy,
    output wire        halted,
    output wire        aborting,
    output wire        err_valid,
    output wire [ 7:0] err_code,
    output wire [ 3:0] err_channel,
    output wire [ 1:0] err_resp,
    output wire [31:0] err_addr,

    // Engine grant
    input  wire offer,
    input  wire yield_cmd,
    output wire take,
    output wire at_bound,
    output wire yielded,
    output wire preempted,
    output wire saved,
    output wire image_live,
    output wire restore,

    // DMA programming, the error and the counters valid only for the owner
    output wire        ch_cmd_valid,
    output wire [ 3:0] ch_cmd_channel,
    output wire [31:0] ch_cmd_base,
    output wire [15:0] ch_cmd_row_bytes,
    output wire [11:0] ch_cmd_rows,
    output wire [31:0] ch_cmd_stride,
    output wire        ch_cmd_target,
    input  wire [10:0] ch_busy,
    input  wire        dma_drained,
    input  wire        dma_err_valid,
    input  wire [ 3:0] dma_err_channel,
    input  wire [31:0] dma_err_addr,
    input  wire [ 1:0] dma_err_resp,
    input  wire [31:0] dma_rd_bytes,
    input  wire [31:0] dma_wr_bytes,
    output wire [15:0] attr,
    input  wire [47:0] iter_acc_sum,
    input  wire        iter_acc_valid,
    input  wire [31:0] warp_clamped,

    // Pass steps for the shared control
    output wire         layout_start,
    output wire         pcfg_load,
    output wire         launch,
    output wire         launch_pass,
    output wire         copy,
    output wire         clear,
    output wire         cancel,
    output wire [`RTM_SETUP_W-1:0] pass_setup
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Job fields
  reg [31:0] tag_reg;
  reg [31:0] in_base_reg;
  reg [31:0] in_stride_reg;
  reg [31:0] pyr_base_reg;
  reg [31:0] prev_base_reg;
  reg [31:0] prev2_base_reg;
  reg [31:0] work_base_reg;
  reg [31:0] flow_base_reg;
  reg [31:0] flow_stride_reg;
  reg [31:0] conf_base_reg;
  reg [31:0] conf_stride_reg;
  reg [11:0] width_reg;
  reg [11:0] height_reg;
  reg tri_reg;
  reg [15:0] thresh_reg;
  reg [15:0] alpha2_reg;
  reg [8:0] k0_reg;
  reg [7:0] k1_reg;
  reg [7:0] k2_reg;
  reg [15:0] p0_reg;
  reg [15:0] p1_reg;
  reg [15:0] d1_reg;
  reg [15:0] gain_reg;
  reg [15:0] attr_reg;

  // Job state machine
  wire check;
  wire check_fail;
  wire plan;
  wire dl_pick;
  wire dl_add_first;
  wire dl_add_zero;
  wire dl_add_elapsed;
  wire dl_add_reserve;
  wire bytes_add;
  wire copy_restore;
  wire copy_a;
  wire copy_a_du;
  wire copy_b;
  wire pass_end;
  wire acc_add;
  wire acc_split;
  wire stop_count;
  wire stop_refused;
  wire [2:0] nlevels;
  wire [31:0] caps;
  wire [31:0] budget;
  wire [2:0] kind;
  wire [2:0] level;
  wire [7:0] count;
  wire [1:0] outcome;
  wire [7:0] code;
  wire seq_start;
  wire no_flow;
  wire deadline;
  wire [2:0] dl_level;
  wire [7:0] dl_pass;
  wire [3:0] early;
  wire [31:0] passes;

  // Layout
  wire layout_done;
  wire [4*12-1:0] level_width;
  wire [4*12-1:0] level_height;
  wire [4*16-1:0] luma_stride;
  wire [4*16-1:0] lflow_stride;
  wire [4*16-1:0] grad_stride;
  wire [4*32-1:0] pyr_offset;
  wire [4*32-1:0] grad_offset;
  wire [4*32-1:0] du_offset;
  wire [4*32-1:0] du2_offset;
  wire [4*48-1:0] stop_limit;
  wire [4*32-1:0] solve0_nominal;
  wire [4*32-1:0] final_nominal;
  wire [4*32-1:0] solve_nominal;
  wire [4*32-1:0] other_nominal;
  wire [4*32-1:0] grad_nominal;
  wire [4*32-1:0] stripe_nominal;
  wire [4*32-1:0] zero_below;
  wire [3:0] level_striped;
  wire [2*32-1:0] spad_grad_offset;
  wire [2*32-1:0] spad_du_offset;
  wire spad_fit;
  wire [4*32-1:0] reserve_run;
  wire [4*32-1:0] reserve_end;
  wire [4*32-1:0] reserve_top;

  rtm_seq_layout #(
      .STAGES  (STAGES),
      .CHAINS  (CHAINS),
      .STRIPE_W(STRIPE_W),
      .SPAD_EN (SPAD_EN),
      .SPAD_KIB(SPAD_KIB)
  ) u_layout (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (layout_start),
      .width           (width_reg),
      .height          (height_reg),
      .thresh          (thresh_reg),
      .nlevels         (nlevels),
      .done            (layout_done),
      .level_width     (level_width),
      .level_height    (level_height),
      .luma_stride     (luma_stride),
      .flow_stride     (lflow_stride),
      .grad_stride     (grad_stride),
      .pyr_offset      (pyr_offset),
      .grad_offset     (grad_offset),
      .du_offset       (du_offset),
      .du2_offset      (du2_offset),
      .stop_limit      (stop_limit),
      .solve0_nominal  (solve0_nominal),
      .final_nominal   (final_nominal),
      .solve_nominal   (solve_nominal),
      .other_nominal   (other_nominal),
      .grad_nominal    (grad_nominal),
      .stripe_nominal  (stripe_nominal),
      .zero_below      (zero_below),
      .level_striped   (level_striped),
      .spad_grad_offset(spad_grad_offset),
      .spad_du_offset  (spad_du_offset),
      .spad_fit        (spad_fit),
      .reserve_run     (reserve_run),
      .reserve_end     (reserve_end),
      .reserve_top     (reserve_top)
  );

  // Current level slices
  wire [1:0] here = level[1:0] - 2'd1;
  wire [11:0] w_here = level_width[here*12+:12];
  wire [11:0] h_here = level_height[here*12+:12];
  wire [47:0] limit_here = stop_limit[here*48+:48];
  wire striped_here = level_striped[here];
  wire stripe_pass = (kind == RTM_PASS_SOLVE) && striped_here;

  // Step through the stripes of a SOLVE pass and sum their change
  wire [11:0] stripe_start;
  wire stripe_more;
  wire stripes_left;
  wire [11:0] window_read_start;
  wire [11:0] window_read_width;
  wire [11:0] window_core_width;
  wire [11:0] window_core_lo;
  wire [11:0] window_core_hi;
  wire stop_early;

  rtm_seq_stripe #(
      .STAGES  (STAGES),
      .STRIPE_W(STRIPE_W)
  ) u_stripe (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (take),
      .step      (pass_end && (kind == RTM_PASS_SOLVE)),
      .striped   (stripe_pass),
      .width     (w_here),
      .core_start(stripe_start),
      .more      (stripe_more),
      .left      (stripes_left),
      .read_start(window_read_start),
      .read_width(window_read_width),
      .core_width(window_core_width),
      .core_lo   (window_core_lo),
      .core_hi   (window_core_hi),
      .clear     (plan),
      .add       (acc_add),
      .change    (iter_acc_sum),
      .split     (acc_split),
      .limit     (limit_here),
      .stop      (stop_early)
  );

  // Divide the pass between the chains, from the stripe window at a striped
  // level. The division settles on the fourth clock after a level or stripe
  // change, which is the earliest a pass can be set up, so keep it no deeper.
  wire [11:0] cut;
  wire cut_split;
  wire [11:0] near_width;
  wire [11:0] far_width;
  wire [11:0] far_column;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] cut_span;
  /* verilator lint_on UNUSEDSIGNAL */
  wire split = (CHAINS == 2) && cut_split;

  rtm_seq_cut #(
      .STAGES(STAGES)
  ) u_cut (
      .clk       (clk),
      .width     (striped_here ? window_read_width : w_here),
      .core_lo   (striped_here ? window_core_lo : 12'd0),
      .core_hi   (striped_here ? window_core_hi : w_here - 12'd1),
      .first     (striped_here ? window_read_start : 12'd0),
      .cut       (cut),
      .split     (cut_split),
      .near_width(near_width),
      .far_width (far_width),
      .far_column(far_column),
      .span      (cut_span)
  );

  // Pick the du planes of a striped level. Odd SOLVE passes write du(l) and
  // even ones the second plane, and each reads what the one before wrote.
  wire du_skip = stripe_pass && (count == 8'd0);
  wire du_write_second = stripe_pass && count[0];
  wire du_read_second = striped_here && !count[0] &&
                        ((kind == RTM_PASS_SOLVE) || (kind == RTM_PASS_PROP));

  // Channel commands, of the planned pass or of an image copy
  wire pass_busy;
  wire [2:0] pass_kind = copy ? RTM_PASS_COPY : kind;

  rtm_seq_pass #(
      .POST_EN(POST_EN)
  ) u_pass (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (launch),
      .cancel          (cancel),
      .kind            (pass_kind),
      .level           (level),
      .nlevels         (nlevels),
      .tri_mode        (tri_reg),
      .busy            (pass_busy),
      .copy_restore    (copy_restore),
      .copy_a          (copy_a),
      .copy_a_du       (copy_a_du),
      .copy_b          (copy_b),
      .stripe          (stripe_pass),
      .read_start      (window_read_start),
      .read_width      (window_read_width),
      .core_start      (stripe_start),
      .core_width      (window_core_width),
      .du_skip         (du_skip),
      .du_read_second  (du_read_second),
      .du_write_second (du_write_second),
      .split           (split),
      .near_width      (near_width),
      .far_width       (far_width),
      .far_column      (far_column),
      .in_base         (in_base_reg),
      .in_stride       (in_stride_reg),
      .pyr_base        (pyr_base_reg),
      .prev_base       (prev_base_reg),
      .prev2_base      (prev2_base_reg),
      .work_base       (work_base_reg),
      .flow_base       (flow_base_reg),
      .flow_stride     (flow_stride_reg),
      .conf_base       (conf_base_reg),
      .conf_stride     (conf_stride_reg),
      .width           (width_reg),
      .height          (height_reg),
      .level_width     (level_width),
      .level_height    (level_height),
      .luma_stride     (luma_stride),
      .lflow_stride    (lflow_stride),
      .grad_stride     (grad_stride),
      .pyr_offset      (pyr_offset),
      .grad_offset     (grad_offset),
      .du_offset       (du_offset),
      .du2_offset      (du2_offset),
      .spad_fit        (spad_fit),
      .spad_grad_offset(spad_grad_offset),
      .spad_du_offset  (spad_du_offset),
      .ch_cmd_valid    (ch_cmd_valid),
      .ch_cmd_channel  (ch_cmd_channel),
      .ch_cmd_base     (ch_cmd_base),
      .ch_cmd_row_bytes(ch_cmd_row_bytes),
      .ch_cmd_rows     (ch_cmd_rows),
      .ch_cmd_stride   (ch_cmd_stride),
      .ch_cmd_target   (ch_cmd_target)
  );

  wire is_iterating_kind = (kind == RTM_PASS_SOLVE0) || (kind == RTM_PASS_SOLVE) ||
                           (kind == RTM_PASS_FINAL);
  wire leaves_du = (kind == RTM_PASS_SOLVE0) || (kind == RTM_PASS_SOLVE);
  wire coarsest_here = (level == nlevels);
  wire grad_at_top = (kind == RTM_PASS_GRAD) && coarsest_here;

  // Deadline terms. A GRAD pass leaves no du, so its write-out is ZERO from
  // its own level down, and nothing at the coarsest level.
  wire [31:0] other_here = other_nominal[here*32+:32];
  wire [31:0] dl_nominal = stripe_pass ? stripe_nominal[here*32+:32] :
                           (kind == RTM_PASS_SOLVE) ? solve_nominal[here*32+:32] :
                           (kind == RTM_PASS_SOLVE0) ? solve0_nominal[here*32+:32] :
                           (kind == RTM_PASS_FINAL) ? final_nominal[here*32+:32] :
                           (kind == RTM_PASS_GRAD) ? grad_nominal[here*32+:32] : other_here;
  wire [31:0] dl_rest = (leaves_du || (kind == RTM_PASS_GRAD && !coarsest_here)) ?
                        other_here : 32'd0;
  wire [31:0] dl_zero_below = grad_at_top ? 32'd0 : zero_below[here*32+:32];

  // Reserve a SPILL and a RESTORE of each image the pass and its write-out leave
  wire [31:0] dl_reserve = grad_at_top ? reserve_top[here*32+:32] :
                           (leaves_du || kind == RTM_PASS_GRAD) ? reserve_run[here*32+:32] :
                           reserve_end[here*32+:32];

  // Check the descriptor once the layout is known
  wire bad_any;
  wire [7:0] bad_code;

  rtm_seq_check #(
      .STAGES  (STAGES),
      .LINE_W  (LINE_W),
      .CHAINS  (CHAINS),
      .STRIPE_W(STRIPE_W),
      .POST_EN(POST_EN),
      .TRI_EN (TRI_EN)
  ) u_check (
      .clk           (clk),
      .evaluate      (check),
      .in_base_low   (in_base_reg[4:0]),
      .in_stride     (in_stride_reg),
      .pyr_base_low  (pyr_base_reg[4:0]),
      .prev_base_low (prev_base_reg[4:0]),
      .prev2_base_low(prev2_base_reg[4:0]),
      .work_base_low (work_base_reg[4:0]),
      .flow_base_low (flow_base_reg[4:0]),
      .flow_stride   (flow_stride_reg),
      .conf_base_low (conf_base_reg[4:0]),
      .conf_stride   (conf_stride_reg),
      .width         (width_reg),
      .height        (height_reg),
      .nlevels       (nlevels),
      .tri_mode      (tri_reg),
      .caps          (caps),
      .alpha2        (alpha2_reg),
      .k0            (k0_reg),
      .k1            (k1_reg),
      .k2            (k2_reg),
      .p0            (p0_reg),
      .p1            (p1_reg),
      .level_width   (level_width),
      .level_height  (level_height),
      .bad           (bad_any),
      .code          (bad_code)
  );

  // Keep the pyramid record, cleared by abort and every error
  wire prev_known;

  rtm_seq_record u_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort_cmd || dma_err_valid || check_fail),
      .push      (pass_end && (kind == RTM_PASS_PYR)),
      .pyr_base  (pyr_base_reg),
      .width     (width_reg),
      .height    (height_reg),
      .nlevels   (nlevels),
      .tri_mode  (tri_reg),
      .evaluate  (check),
      .prev_base (prev_base_reg),
      .prev2_base(prev2_base_reg),
      .prev_known(prev_known)
  );

  // Measure pass lengths, SOLVE passes for the deadline
  wire [31:0] solve_cycles;

  rtm_seq_timer u_timer (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_begin  (launch_pass && (stripe_start == 12'd0)),
      .hold        (preempted || copy),
      .restart     (take || (pass_end && !is_iterating_kind)),
      .solve_end   (pass_end && (kind == RTM_PASS_SOLVE) && !stripes_left),
      .final_end   (pass_end && (kind == RTM_PASS_FINAL)),
      .solve_cycles(solve_cycles)
  );

  // Sum the deadline terms of the planned pass
  wire [31:0] job_cycles;
  wire dl_refused;

  rtm_seq_deadline u_deadline (
      .clk        (clk),
      .pick       (dl_pick),
      .add_first  (dl_add_first),
      .add_zero   (dl_add_zero),
      .add_elapsed(dl_add_elapsed),
      .add_reserve(dl_add_reserve),
      .nominal    (dl_nominal),
      .measured   ((kind == RTM_PASS_SOLVE) ? solve_cycles : 32'd0),
      .rest       (dl_rest),
      .zero_below (dl_zero_below),
      .elapsed    (job_cycles),
      .reserve    (dl_reserve),
      .budget     (budget),
      .refused    (dl_refused)
  );

  // Sequence the job and its passes
  rtm_seq_job u_job (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_valid     (s_desc_valid),
      .desc_ready     (s_desc_ready),
      .desc_flags     (s_desc_data[RTM_DESC_FLAGS_LSB+:2]),
      .desc_levels    (s_desc_data[RTM_DESC_LEVELS_LSB+:3]),
      .desc_caps      (s_desc_data[RTM_DESC_CAPS_LSB+:32]),
      .desc_budget    (s_desc_data[RTM_DESC_BUDGET_LSB+:32]),
      .take           (take),
      .cmpl_valid     (m_cmpl_valid),
      .cmpl_ready     (m_cmpl_ready),
      .offer          (offer),
      .yield_cmd      (yield_cmd),
      .spad_fit       (spad_fit),
      .at_bound       (at_bound),
      .yielded        (yielded),
      .preempted      (preempted),
      .saved          (saved),
      .image_live     (image_live),
      .copy           (copy),
      .copy_restore   (copy_restore),
      .copy_a         (copy_a),
      .copy_a_du      (copy_a_du),
      .copy_b         (copy_b),
      .abort_cmd      (abort_cmd),
      .err_valid      (err_valid),
      .busy           (busy),
      .cancel         (cancel),
      .ch_busy        (ch_busy),
      .dma_drained    (dma_drained),
      .dma_err_valid  (dma_err_valid),
      .dma_err_channel(dma_err_channel),
      .layout_done    (layout_done),
      .bad_any        (bad_any),
      .bad_code       (bad_code),
      .prev_known     (prev_known),
      .pass_busy      (pass_busy),
      .iter_acc_valid (iter_acc_valid),
      .stripe_more    (stripe_more),
      .stripes_left   (stripes_left),
      .stop_early     (stop_early),
      .dl_refused     (dl_refused),
      .level_striped  (level_striped),
      .layout_start   (layout_start),
      .check          (check),
      .check_fail     (check_fail),
      .plan           (plan),
      .dl_pick        (dl_pick),
      .dl_add_first   (dl_add_first),
      .dl_add_zero    (dl_add_zero),
      .dl_add_elapsed (dl_add_elapsed),
      .dl_add_reserve (dl_add_reserve),
      .pcfg_load      (pcfg_load),
      .launch         (launch),
      .launch_pass    (launch_pass),
      .bytes_add      (bytes_add),
      .pass_end       (pass_end),
      .acc_add        (acc_add),
      .acc_split      (acc_split),
      .clear          (clear),
      .stop_count     (stop_count),
      .stop_refused   (stop_refused),
      .nlevels        (nlevels),
      .caps           (caps),
      .budget         (budget),
      .kind           (kind),
      .level          (level),
      .count          (count),
      .outcome        (outcome),
      .code           (code),
      .seq_start      (seq_start),
      .no_flow        (no_flow),
      .deadline       (deadline),
      .dl_level       (dl_level),
      .dl_pass        (dl_pass),
      .early          (early),
      .passes         (passes),
      .aborting       (aborting)
  );

  // Capture the job
  always @(posedge clk) begin
    if (take) begin
      tag_reg         <= s_desc_data[RTM_DESC_TAG_LSB+:32];
      in_base_reg     <= s_desc_data[RTM_DESC_IN_BASE_LSB+:32];
      in_stride_reg   <= s_desc_data[RTM_DESC_IN_STRIDE_LSB+:32];
      pyr_base_reg    <= s_desc_data[RTM_DESC_PYR_BASE_LSB+:32];
      prev_base_reg   <= s_desc_data[RTM_DESC_PREV_BASE_LSB+:32];
      prev2_base_reg  <= s_desc_data[RTM_DESC_PREV2_BASE_LSB+:32];
      work_base_reg   <= s_desc_data[RTM_DESC_WORK_BASE_LSB+:32];
      flow_base_reg   <= s_desc_data[RTM_DESC_FLOW_BASE_LSB+:32];
      flow_stride_reg <= s_desc_data[RTM_DESC_FLOW_STRIDE_LSB+:32];
      conf_base_reg   <= s_desc_data[RTM_DESC_CONF_BASE_LSB+:32];
      conf_stride_reg <= s_desc_data[RTM_DESC_CONF_STRIDE_LSB+:32];
      width_reg       <= s_desc_data[RTM_DESC_WIDTH_LSB+:12];
      height_reg      <= s_desc_data[RTM_DESC_HEIGHT_LSB+:12];
      tri_reg         <= s_desc_data[RTM_DESC_TRI_BIT];
      thresh_reg      <= s_desc_data[RTM_DESC_THRESH_LSB+:16];
      alpha2_reg      <= s_desc_data[RTM_DESC_ALPHA2_LSB+:16];
      k0_reg          <= s_desc_data[RTM_DESC_K0_LSB+:9];
      k1_reg          <= s_desc_data[RTM_DESC_K1_LSB+:8];
      k2_reg          <= s_desc_data[RTM_DESC_K2_LSB+:8];
      p0_reg          <= s_desc_data[RTM_DESC_P0_LSB+:16];
      p1_reg          <= s_desc_data[RTM_DESC_P1_LSB+:16];
      d1_reg          <= s_desc_data[RTM_DESC_D1_LSB+:16];
      gain_reg        <= s_desc_data[RTM_DESC_GAIN_LSB+:16];
    end
  end

  // Keep the AXI attributes of the job for the DMA
  always @(posedge clk) begin
    if (!rst_n) begin
      attr_reg <= RTM_RST_AXI_ATTR[15:0];
    end else if (take) begin
      attr_reg <= s_desc_data[RTM_DESC_ATTR_LSB+:16];
    end
  end

  // Build the completion record and hold the first error
  wire warp_pass_end = pass_end && (kind == RTM_PASS_SOLVE0 || kind == RTM_PASS_GRAD);
  wire restore_end = bytes_add && copy && copy_restore;

  rtm_seq_report u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .take           (take),
      .stop           (stop_count),
      .stop_refused   (stop_refused),
      .hold           (preempted),
      .preempt        (yielded),
      .bytes_add      (bytes_add),
      .restore_end    (restore_end),
      .warp_end       (warp_pass_end),
      .check_fail     (check_fail),
      .check_code     (bad_code),
      .tag            (tag_reg),
      .outcome        (outcome),
      .code           (code),
      .seq_start      (seq_start),
      .no_flow        (no_flow),
      .deadline       (deadline),
      .dl_level       (dl_level),
      .dl_pass        (dl_pass),
      .early          (early),
      .passes         (passes),
      .cycles         (job_cycles),
      .record         (m_cmpl_data),
      .warp_clamped   (warp_clamped),
      .dma_rd_bytes   (dma_rd_bytes),
      .dma_wr_bytes   (dma_wr_bytes),
      .dma_err_valid  (dma_err_valid),
      .dma_err_channel(dma_err_channel),
      .dma_err_addr   (dma_err_addr),
      .dma_err_resp   (dma_err_resp),
      .err_clear_cmd  (err_clear_cmd),
      .err_valid      (err_valid),
      .err_code       (err_code),
      .err_channel    (err_channel),
      .err_resp       (err_resp),
      .err_addr       (err_addr)
  );

  // Hand the planned pass to the shared control
  assign pass_setup[RTM_SETUP_KIND_LSB+:3] = kind;
  assign pass_setup[RTM_SETUP_LEVEL_LSB+:3] = level;
  assign pass_setup[RTM_SETUP_NLEVELS_LSB+:3] = nlevels;
  assign pass_setup[RTM_SETUP_TRI_BIT] = tri_reg;
  assign pass_setup[RTM_SETUP_WIDTH_LSB+:12] = width_reg;
  assign pass_setup[RTM_SETUP_HEIGHT_LSB+:12] = height_reg;
  assign pass_setup[RTM_SETUP_W_HERE_LSB+:12] = w_here;
  assign pass_setup[RTM_SETUP_H_HERE_LSB+:12] = h_here;
  assign pass_setup[RTM_SETUP_STRIPE_BIT] = stripe_pass;
  assign pass_setup[RTM_SETUP_DU_SKIP_BIT] = du_skip;
  assign pass_setup[RTM_SETUP_READ_START_LSB+:12] = window_read_start;
  assign pass_setup[RTM_SETUP_READ_W_LSB+:12] = window_read_width;
  assign pass_setup[RTM_SETUP_CORE_W_LSB+:12] = window_core_width;
  assign pass_setup[RTM_SETUP_CORE_LO_LSB+:12] = window_core_lo;
  assign pass_setup[RTM_SETUP_CORE_HI_LSB+:12] = window_core_hi;
  assign pass_setup[RTM_SETUP_SPLIT_BIT] = split;
  assign pass_setup[RTM_SETUP_CUT_LSB+:12] = cut;
  assign pass_setup[RTM_SETUP_K0_LSB+:9] = k0_reg;
  assign pass_setup[RTM_SETUP_K1_LSB+:8] = k1_reg;
  assign pass_setup[RTM_SETUP_K2_LSB+:8] = k2_reg;
  assign pass_setup[RTM_SETUP_P0_LSB+:16] = p0_reg;
  assign pass_setup[RTM_SETUP_P1_LSB+:16] = p1_reg;
  assign pass_setup[RTM_SETUP_D1_LSB+:16] = d1_reg;
  assign pass_setup[RTM_SETUP_ALPHA2_LSB+:16] = alpha2_reg;
  assign pass_setup[RTM_SETUP_GAIN_LSB+:16] = gain_reg;

  assign attr = attr_reg;
  assign restore = copy_restore;
  assign halted = err_valid;

endmodule
