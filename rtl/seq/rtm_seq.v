// Rotuma-OFA job and pass sequencer

module rtm_seq #(
    parameter integer STAGES   = 32,
    parameter integer LINE_W   = 960,
    parameter integer CHAIN_W  = 960,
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
    input  wire [582:0] s_desc_data,
    output wire         m_cmpl_valid,
    input  wire         m_cmpl_ready,
    output wire [223:0] m_cmpl_data,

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

    // DMA programming
    output wire        ch_cmd_valid,
    output wire [ 3:0] ch_cmd_channel,
    output wire [31:0] ch_cmd_base,
    output wire [15:0] ch_cmd_row_bytes,
    output wire [11:0] ch_cmd_rows,
    output wire [31:0] ch_cmd_stride,
    output wire        ch_cmd_target,
    input  wire [ 9:0] ch_busy,
    output wire        dma_abort,
    output wire        dma_clear,
    output wire        dma_count_clear,
    input  wire        dma_drained,
    input  wire        dma_err_valid,
    input  wire [ 3:0] dma_err_channel,
    input  wire [31:0] dma_err_addr,
    input  wire [ 1:0] dma_err_resp,
    input  wire [31:0] dma_rd_bytes,
    input  wire [31:0] dma_wr_bytes,
    output wire [15:0] dma_attr,

    // Datapath control
    output wire [191:0] pcfg,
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

  // Job states
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_START = 5'd1;
  localparam [4:0] S_LAYOUT = 5'd2;
  localparam [4:0] S_CHECK = 5'd3;
  localparam [4:0] S_VERDICT = 5'd4;
  localparam [4:0] S_PLAN = 5'd5;
  localparam [4:0] S_DL_PICK = 5'd6;
  localparam [4:0] S_DL_ADD1 = 5'd7;
  localparam [4:0] S_DL_ADD2 = 5'd8;
  localparam [4:0] S_DL_ADD3 = 5'd9;
  localparam [4:0] S_DL_CMP = 5'd10;
  localparam [4:0] S_SETUP = 5'd11;
  localparam [4:0] S_LAUNCH = 5'd12;
  localparam [4:0] S_ISSUE = 5'd13;
  localparam [4:0] S_WAIT = 5'd14;
  localparam [4:0] S_PASS_END = 5'd15;
  localparam [4:0] S_ACC_WAIT = 5'd16;
  localparam [4:0] S_ACC_CMP = 5'd17;
  localparam [4:0] S_DRAIN = 5'd18;
  localparam [4:0] S_CLEAR = 5'd19;
  localparam [4:0] S_REPORT = 5'd20;
  localparam [4:0] S_ACC_SPLIT = 5'd21;

  localparam [1:0] SETTLE_CYCLES = 2'd2;
  localparam CORE_RAW = CHAIN_W - 2 * STAGES;
  localparam [11:0] CORE_STEP = (CORE_RAW > 0) ? CORE_RAW[11:0] : 12'd1;
  localparam integer ACC_SUM_W = RTM_ACC_W + 8;

  reg [4:0] state_reg;

  // Job fields
  reg [31:0] tag_reg;
  reg [1:0] flags_reg;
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
  reg [2:0] nlevels_reg;
  reg tri_reg;
  reg [31:0] caps_reg;
  reg [15:0] thresh_reg;
  reg [31:0] budget_reg;
  reg [15:0] alpha2_reg;
  reg [8:0] k0_reg;
  reg [7:0] k1_reg;
  reg [7:0] k2_reg;
  reg [15:0] p0_reg;
  reg [15:0] p1_reg;
  reg [15:0] d1_reg;
  reg [15:0] gain_reg;
  reg [15:0] attr_reg;

  // Pass progress
  reg [2:0] kind_reg;
  reg [2:0] level_reg;
  reg [7:0] count_reg;
  reg writeout_reg;
  reg [1:0] settle_reg;
  reg [31:0] pass_cycles_reg;
  reg [31:0] solve_cycles_reg;

  // Stripe progress of a striped SOLVE pass
  reg [11:0] stripe_start_reg;
  reg stripe_more_reg;
  reg [ACC_SUM_W-1:0] acc_total_reg;

  // Record fields
  reg [1:0] outcome_reg;
  reg [7:0] code_reg;
  reg seq_start_reg;
  reg no_flow_reg;
  reg deadline_reg;
  reg [2:0] dl_level_reg;
  reg [7:0] dl_pass_reg;
  reg [3:0] early_reg;
  reg [31:0] passes_reg;
  reg [31:0] cycles_reg;
  reg counting_reg;
  reg [31:0] clamped_reg;
  reg [31:0] rd_bytes_reg;
  reg [31:0] wr_bytes_reg;

  // Error capture
  reg err_valid_reg;
  reg [7:0] err_code_reg;
  reg [3:0] err_channel_reg;
  reg [1:0] err_resp_reg;
  reg [31:0] err_addr_reg;
  reg aborting_reg;

  // Early stop compare halves
  reg stop_hi_lt_reg;
  reg stop_hi_eq_reg;
  reg stop_lo_lt_reg;

  // Outputs held in registers
  reg [RTM_PCFG_W-1:0] pcfg_reg;
  reg route_rd0_pyr_reg;
  reg route_g_mem_reg;
  reg pass_start_reg;
  reg dp_clear_reg;
  reg dma_abort_reg;
  reg dma_clear_reg;
  reg dma_count_clear_reg;

  // Abort and AXI errors end a running job through the drain
  wire job_running = (state_reg != S_IDLE) && (state_reg != S_DRAIN) &&
                     (state_reg != S_CLEAR) && (state_reg != S_REPORT);
  wire take = s_desc_valid & s_desc_ready;
  wire cmpl_sent = m_cmpl_valid & m_cmpl_ready;
  wire abort_job = job_running & abort_cmd;
  wire axi_fail = job_running & dma_err_valid & ~abort_cmd;
  wire capture_axi = dma_err_valid & ~err_valid_reg;
  wire pass_done = (settle_reg == 2'd0) && (ch_busy == {RTM_NUM_CH{1'b0}});
  wire pass_finished = (state_reg == S_WAIT) && pass_done;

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
  wire [4*32-1:0] iter_nominal;
  wire [4*32-1:0] other_nominal;
  wire [4*32-1:0] stripe_nominal;
  wire [4*32-1:0] zero_below;
  wire [3:0] level_striped;
  wire [2*32-1:0] spad_grad_offset;
  wire [2*32-1:0] spad_du_offset;
  wire spad_fit;

  rtm_seq_layout #(
      .STAGES  (STAGES),
      .CHAIN_W (CHAIN_W),
      .SPAD_EN (SPAD_EN),
      .SPAD_KIB(SPAD_KIB)
  ) u_layout (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (state_reg == S_START),
      .width           (width_reg),
      .height          (height_reg),
      .thresh          (thresh_reg),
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
      .iter_nominal    (iter_nominal),
      .other_nominal   (other_nominal),
      .stripe_nominal  (stripe_nominal),
      .zero_below      (zero_below),
      .level_striped   (level_striped),
      .spad_grad_offset(spad_grad_offset),
      .spad_du_offset  (spad_du_offset),
      .spad_fit        (spad_fit)
  );

  // Current level slices
  wire [1:0] here = level_reg[1:0] - 2'd1;
  wire [11:0] w_here = level_width[here*12+:12];
  wire [11:0] h_here = level_height[here*12+:12];
  wire [7:0] cap_here = caps_reg[here*8+:8];
  wire [47:0] limit_here = stop_limit[here*48+:48];
  wire striped_here = level_striped[here];
  wire stripe_pass = (kind_reg == RTM_PASS_SOLVE) && striped_here;

  // Register the stripe window, which settles a clock after a stripe or level change
  wire window_last;
  wire [11:0] window_read_start;
  wire [11:0] window_read_width;
  wire [11:0] window_core_width;
  wire [11:0] window_core_lo;
  wire [11:0] window_core_hi;
  reg window_last_reg;
  reg [11:0] window_read_start_reg;
  reg [11:0] window_read_width_reg;
  reg [11:0] window_core_width_reg;
  reg [11:0] window_core_lo_reg;
  reg [11:0] window_core_hi_reg;

  rtm_seq_window #(
      .STAGES (STAGES),
      .CHAIN_W(CHAIN_W)
  ) u_window (
      .width     (w_here),
      .core_start(stripe_start_reg),
      .last      (window_last),
      .read_start(window_read_start),
      .read_width(window_read_width),
      .core_width(window_core_width),
      .core_lo   (window_core_lo),
      .core_hi   (window_core_hi)
  );

  always @(posedge clk) begin
    window_last_reg       <= window_last;
    window_read_start_reg <= window_read_start;
    window_read_width_reg <= window_read_width;
    window_core_width_reg <= window_core_width;
    window_core_lo_reg    <= window_core_lo;
    window_core_hi_reg    <= window_core_hi;
  end

  // Pick the du planes of a striped level. Odd SOLVE passes write du(l) and
  // even ones the second plane, and each reads what the one before wrote.
  wire du_skip = stripe_pass && (count_reg == 8'd0);
  wire du_write_second = stripe_pass && count_reg[0];
  wire du_read_second = striped_here && !count_reg[0] &&
                        ((kind_reg == RTM_PASS_SOLVE) || (kind_reg == RTM_PASS_PROP));

  // Channel commands
  wire pass_busy;

  rtm_seq_pass #(
      .POST_EN(POST_EN)
  ) u_pass (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (state_reg == S_LAUNCH),
      .cancel          (abort_job | axi_fail),
      .kind            (kind_reg),
      .level           (level_reg),
      .nlevels         (nlevels_reg),
      .tri_mode        (tri_reg),
      .busy            (pass_busy),
      .stripe          (stripe_pass),
      .read_start      (window_read_start_reg),
      .read_width      (window_read_width_reg),
      .core_start      (stripe_start_reg),
      .core_width      (window_core_width_reg),
      .du_skip         (du_skip),
      .du_read_second  (du_read_second),
      .du_write_second (du_write_second),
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

  wire is_iterating_kind = (kind_reg == RTM_PASS_SOLVE0) || (kind_reg == RTM_PASS_SOLVE) ||
                           (kind_reg == RTM_PASS_FINAL);
  wire leaves_du = (kind_reg == RTM_PASS_SOLVE0) || (kind_reg == RTM_PASS_SOLVE);
  wire stripes_left = stripe_pass && !window_last_reg;
  wire counted_kind = is_iterating_kind && !stripes_left;
  wire [7:0] count_next = count_reg + 8'd1;
  wire coarsest_here = (level_reg == nlevels_reg);
  wire grad_at_top = (kind_reg == RTM_PASS_GRAD) && coarsest_here;

  // Level-start pass of the next level, coarsest after PYR, else the one below
  wire [1:0] start_index = (kind_reg == RTM_PASS_PYR) ? nlevels_reg[1:0] - 2'd1 :
                           level_reg[1:0] - 2'd2;
  wire start_striped = level_striped[start_index];

  function automatic [2:0] start_kind;
    input [7:0] cap;
    begin
      if (cap == 8'd0) begin
        start_kind = RTM_PASS_ZERO;
      end else if (start_striped) begin
        start_kind = RTM_PASS_GRAD;
      end else begin
        start_kind = RTM_PASS_SOLVE0;
      end
    end
  endfunction

  // Deadline terms. A GRAD pass leaves no du, so its write-out is ZERO from
  // its own level down, and nothing at the coarsest level.
  wire [31:0] other_here = other_nominal[here*32+:32];
  wire [31:0] dl_nominal = stripe_pass ? stripe_nominal[here*32+:32] :
                           is_iterating_kind ? iter_nominal[here*32+:32] : other_here;
  wire [31:0] dl_rest = (leaves_du || (kind_reg == RTM_PASS_GRAD && !coarsest_here)) ?
                        other_here : 32'd0;
  wire [31:0] dl_zero_below = grad_at_top ? 32'd0 : zero_below[here*32+:32];

  // Check the descriptor once the layout is known
  wire bad_any;
  wire [7:0] bad_code;

  rtm_seq_check #(
      .STAGES (STAGES),
      .LINE_W (LINE_W),
      .POST_EN(POST_EN),
      .TRI_EN (TRI_EN)
  ) u_check (
      .clk           (clk),
      .evaluate      (state_reg == S_CHECK),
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
      .nlevels       (nlevels_reg),
      .tri_mode      (tri_reg),
      .caps          (caps_reg),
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
      .clear     (abort_cmd || dma_err_valid || (state_reg == S_VERDICT && bad_any)),
      .push      ((state_reg == S_PASS_END) && (kind_reg == RTM_PASS_PYR)),
      .pyr_base  (pyr_base_reg),
      .width     (width_reg),
      .height    (height_reg),
      .nlevels   (nlevels_reg),
      .tri_mode  (tri_reg),
      .evaluate  (state_reg == S_CHECK),
      .prev_base (prev_base_reg),
      .prev2_base(prev2_base_reg),
      .prev_known(prev_known)
  );

  // Sum the deadline terms of the planned pass
  wire dl_refused;

  rtm_seq_deadline u_deadline (
      .clk        (clk),
      .pick       (state_reg == S_DL_PICK),
      .add_first  (state_reg == S_DL_ADD1),
      .add_zero   (state_reg == S_DL_ADD2),
      .add_elapsed(state_reg == S_DL_ADD3),
      .nominal    (dl_nominal),
      .measured   ((kind_reg == RTM_PASS_SOLVE) ? solve_cycles_reg : 32'd0),
      .rest       (dl_rest),
      .zero_below (dl_zero_below),
      .elapsed    (cycles_reg),
      .budget     (budget_reg),
      .refused    (dl_refused)
  );

  // Sequence the job
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      kind_reg      <= RTM_PASS_PYR;
      level_reg     <= 3'd0;
      count_reg     <= 8'd0;
      writeout_reg  <= 1'b0;
      settle_reg    <= 2'd0;
      outcome_reg   <= RTM_OUT_DONE;
      code_reg      <= RTM_ERR_NONE;
      seq_start_reg <= 1'b0;
      no_flow_reg   <= 1'b0;
      deadline_reg  <= 1'b0;
      dl_level_reg  <= 3'd0;
      dl_pass_reg   <= 8'd0;
      early_reg     <= 4'd0;
      passes_reg    <= 32'd0;
      aborting_reg  <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (take) begin
            state_reg     <= S_START;
            kind_reg      <= RTM_PASS_PYR;
            level_reg     <= 3'd0;
            count_reg     <= 8'd0;
            writeout_reg  <= 1'b0;
            outcome_reg   <= RTM_OUT_DONE;
            code_reg      <= RTM_ERR_NONE;
            seq_start_reg <= 1'b0;
            no_flow_reg   <= 1'b0;
            deadline_reg  <= 1'b0;
            dl_level_reg  <= 3'd0;
            dl_pass_reg   <= 8'd0;
            early_reg     <= 4'd0;
            passes_reg    <= 32'd0;
          end
        end

        S_START: state_reg <= S_LAYOUT;

        S_LAYOUT: begin
          if (layout_done) begin
            state_reg <= S_CHECK;
          end
        end

        S_CHECK: state_reg <= S_VERDICT;

        // Report the first failed check by priority
        S_VERDICT: begin
          if (bad_any) begin
            state_reg   <= S_REPORT;
            outcome_reg <= RTM_OUT_ERROR;
            code_reg    <= bad_code;
          end else begin
            state_reg <= S_SETUP;
            seq_start_reg <= flags_reg[RTM_FLAG_SEQ_START] ||
                             (!flags_reg[RTM_FLAG_PREV_VALID] && !prev_known);
          end
        end

        // Check the deadline before every pass after PYR
        S_PLAN: begin
          if (writeout_reg || budget_reg == 32'd0) begin
            state_reg <= S_SETUP;
          end else begin
            state_reg <= S_DL_PICK;
          end
        end
        S_DL_PICK: state_reg <= S_DL_ADD1;
        S_DL_ADD1: state_reg <= S_DL_ADD2;
        S_DL_ADD2: state_reg <= S_DL_ADD3;
        S_DL_ADD3: state_reg <= S_DL_CMP;
        S_DL_CMP: begin
          if (!dl_refused) begin
            state_reg <= S_SETUP;
          end else begin
            // Write out from the state before the refused pass
            writeout_reg <= 1'b1;
            deadline_reg <= 1'b1;
            dl_level_reg <= level_reg;
            dl_pass_reg  <= count_reg;
            if (count_reg != 8'd0) begin
              kind_reg  <= RTM_PASS_PROP;
              state_reg <= S_SETUP;
            end else if (level_reg != nlevels_reg) begin
              kind_reg  <= RTM_PASS_ZERO;
              state_reg <= S_SETUP;
            end else begin
              no_flow_reg <= 1'b1;
              state_reg   <= S_REPORT;
            end
          end
        end

        S_SETUP:  state_reg <= S_LAUNCH;
        S_LAUNCH: state_reg <= S_ISSUE;

        S_ISSUE: begin
          if (!pass_busy) begin
            state_reg  <= S_WAIT;
            settle_reg <= SETTLE_CYCLES;
          end
        end

        S_WAIT: begin
          if (settle_reg != 2'd0) begin
            settle_reg <= settle_reg - 2'd1;
          end else if (pass_done) begin
            state_reg <= S_PASS_END;
          end
        end

        // Choose the next pass
        S_PASS_END: begin
          if (counted_kind) begin
            count_reg             <= count_next;
            passes_reg[here*8+:8] <= count_next;
          end
          case (kind_reg)
            RTM_PASS_PYR: begin
              if (seq_start_reg) begin
                no_flow_reg <= 1'b1;
                state_reg   <= S_REPORT;
              end else begin
                level_reg <= nlevels_reg;
                count_reg <= 8'd0;
                kind_reg  <= start_kind(caps_reg[(nlevels_reg-3'd1)*8+:8]);
                state_reg <= S_PLAN;
              end
            end
            RTM_PASS_GRAD: begin
              kind_reg  <= RTM_PASS_SOLVE;
              state_reg <= S_PLAN;
            end
            RTM_PASS_SOLVE0: state_reg <= S_ACC_WAIT;
            RTM_PASS_SOLVE:  state_reg <= S_ACC_WAIT;
            default: begin
              if (level_reg == 3'd1) begin
                state_reg <= S_REPORT;
              end else begin
                level_reg <= level_reg - 3'd1;
                count_reg <= 8'd0;
                kind_reg <= writeout_reg ? RTM_PASS_ZERO : start_kind(
                    caps_reg[(level_reg-3'd2)*8+:8]
                );
                state_reg <= S_PLAN;
              end
            end
          endcase
        end

        // Sum the change of every stripe, then test the whole pass
        S_ACC_WAIT: begin
          if (iter_acc_valid) begin
            state_reg <= stripe_more_reg ? S_SETUP : S_ACC_SPLIT;
          end
        end
        S_ACC_SPLIT: state_reg <= S_ACC_CMP;

        // Stop the level early, close it at a cap of 1 or run the next pass
        S_ACC_CMP: begin
          state_reg <= S_PLAN;
          if (stop_hi_lt_reg || (stop_hi_eq_reg && stop_lo_lt_reg)) begin
            kind_reg        <= RTM_PASS_PROP;
            early_reg[here] <= 1'b1;
          end else if (count_reg == cap_here) begin
            kind_reg <= RTM_PASS_PROP;
          end else if (count_next == cap_here && !striped_here) begin
            kind_reg <= RTM_PASS_FINAL;
          end else begin
            kind_reg <= RTM_PASS_SOLVE;
          end
        end

        S_DRAIN: begin
          if (settle_reg != 2'd0) begin
            settle_reg <= settle_reg - 2'd1;
          end else if (dma_drained) begin
            state_reg    <= S_CLEAR;
            aborting_reg <= 1'b0;
          end
        end

        S_CLEAR: state_reg <= S_REPORT;

        S_REPORT: begin
          if (cmpl_sent) begin
            state_reg <= S_IDLE;
          end
        end

        default: state_reg <= S_IDLE;
      endcase

      // Leave for the drain on abort or AXI error
      if (abort_job) begin
        state_reg    <= S_DRAIN;
        settle_reg   <= SETTLE_CYCLES;
        aborting_reg <= 1'b1;
        outcome_reg  <= RTM_OUT_ABORTED;
        code_reg     <= RTM_ERR_NONE;
      end else if (axi_fail) begin
        state_reg   <= S_DRAIN;
        settle_reg  <= SETTLE_CYCLES;
        outcome_reg <= RTM_OUT_ERROR;
        code_reg    <= (dma_err_channel < RTM_CH_WR0) ? RTM_ERR_AXI_READ : RTM_ERR_AXI_WRITE;
      end
    end
  end

  // Capture the job
  always @(posedge clk) begin
    if (!rst_n) begin
      attr_reg <= RTM_RST_AXI_ATTR[15:0];
    end else if (take) begin
      attr_reg <= s_desc_data[RTM_DESC_ATTR_LSB+:16];
    end
  end

  always @(posedge clk) begin
    if (take) begin
      tag_reg         <= s_desc_data[RTM_DESC_TAG_LSB+:32];
      flags_reg       <= s_desc_data[RTM_DESC_FLAGS_LSB+:2];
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
      nlevels_reg     <= s_desc_data[RTM_DESC_LEVELS_LSB+:3];
      tri_reg         <= s_desc_data[RTM_DESC_TRI_BIT];
      caps_reg        <= s_desc_data[RTM_DESC_CAPS_LSB+:32];
      thresh_reg      <= s_desc_data[RTM_DESC_THRESH_LSB+:16];
      budget_reg      <= s_desc_data[RTM_DESC_BUDGET_LSB+:32];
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

  // Step to the next stripe at the end of each one
  always @(posedge clk) begin
    if (!rst_n) begin
      stripe_start_reg <= 12'd0;
      stripe_more_reg  <= 1'b0;
    end else if (take) begin
      stripe_start_reg <= 12'd0;
      stripe_more_reg  <= 1'b0;
    end else if (state_reg == S_PASS_END && kind_reg == RTM_PASS_SOLVE) begin
      stripe_start_reg <= stripes_left ? stripe_start_reg + CORE_STEP : 12'd0;
      stripe_more_reg  <= stripes_left;
    end
  end

  // Sum the change over the stripes of a pass
  localparam integer SCALED_W = ACC_SUM_W + 5;
  localparam integer HALF_W = SCALED_W / 2;

  always @(posedge clk) begin
    if (state_reg == S_PLAN) begin
      acc_total_reg <= {ACC_SUM_W{1'b0}};
    end else if (state_reg == S_ACC_WAIT && iter_acc_valid) begin
      acc_total_reg <= acc_total_reg + {{(ACC_SUM_W - RTM_ACC_W) {1'b0}}, iter_acc_sum};
    end
  end

  // Split the early-stop compare over two clocks
  wire [SCALED_W-1:0] acc_scaled = {acc_total_reg, 5'd0};
  wire [SCALED_W-1:0] limit_wide = {{(SCALED_W - 48) {1'b0}}, limit_here};

  always @(posedge clk) begin
    if (state_reg == S_ACC_SPLIT) begin
      stop_hi_lt_reg <= acc_scaled[SCALED_W-1:HALF_W] < limit_wide[SCALED_W-1:HALF_W];
      stop_hi_eq_reg <= acc_scaled[SCALED_W-1:HALF_W] == limit_wide[SCALED_W-1:HALF_W];
      stop_lo_lt_reg <= acc_scaled[HALF_W-1:0] < limit_wide[HALF_W-1:0];
    end
  end

  // Measure pass lengths, SOLVE passes for the deadline
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_cycles_reg  <= 32'd0;
      solve_cycles_reg <= 32'd0;
    end else begin
      if (state_reg == S_LAUNCH && stripe_start_reg == 12'd0) begin
        pass_cycles_reg <= 32'd1;
      end else if (pass_cycles_reg != 32'hFFFF_FFFF) begin
        pass_cycles_reg <= pass_cycles_reg + 32'd1;
      end
      if (take || (state_reg == S_PASS_END && !is_iterating_kind)) begin
        solve_cycles_reg <= 32'd0;
      end else if (state_reg == S_PASS_END && kind_reg == RTM_PASS_SOLVE && !stripes_left) begin
        solve_cycles_reg <= pass_cycles_reg;
      end else if (state_reg == S_PASS_END && kind_reg == RTM_PASS_FINAL) begin
        solve_cycles_reg <= 32'd0;
      end
    end
  end

  // Count job cycles up to the last write response
  wire last_pass = (kind_reg == RTM_PASS_PYR) ? seq_start_reg :
                   (!leaves_du && (kind_reg != RTM_PASS_GRAD) && (level_reg == 3'd1));
  wire stop_count = (pass_finished && last_pass) ||
                    (state_reg == S_VERDICT && bad_any) ||
                    (state_reg == S_DL_CMP && dl_refused && count_reg == 8'd0 &&
                     level_reg == nlevels_reg) ||
                    (state_reg == S_CLEAR);

  always @(posedge clk) begin
    if (!rst_n) begin
      counting_reg <= 1'b0;
      cycles_reg   <= 32'd0;
    end else if (take) begin
      counting_reg <= 1'b1;
      cycles_reg   <= 32'd0;
    end else if (counting_reg) begin
      if (cycles_reg != 32'hFFFF_FFFF) begin
        cycles_reg <= cycles_reg + 32'd1;
      end
      if (stop_count) begin
        counting_reg <= 1'b0;
      end
    end
  end

  // Sum clamped samples at the end of every warping pass
  always @(posedge clk) begin
    if (take) begin
      clamped_reg <= 32'd0;
    end else if (state_reg == S_PASS_END &&
                 (kind_reg == RTM_PASS_SOLVE0 || kind_reg == RTM_PASS_GRAD)) begin
      clamped_reg <= clamped_reg + warp_clamped;
    end
  end

  // Sample the traffic counters as the record is built
  always @(posedge clk) begin
    if (state_reg != S_REPORT) begin
      rd_bytes_reg <= dma_rd_bytes;
      wr_bytes_reg <= dma_wr_bytes;
    end
  end

  // Hold the first error until software clears it
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg   <= 1'b0;
      err_code_reg    <= RTM_ERR_NONE;
      err_channel_reg <= 4'd0;
      err_resp_reg    <= 2'd0;
      err_addr_reg    <= 32'd0;
    end else if (capture_axi) begin
      err_valid_reg   <= 1'b1;
      err_code_reg    <= (dma_err_channel < RTM_CH_WR0) ? RTM_ERR_AXI_READ : RTM_ERR_AXI_WRITE;
      err_channel_reg <= dma_err_channel;
      err_resp_reg    <= dma_err_resp;
      err_addr_reg    <= dma_err_addr;
    end else if (state_reg == S_VERDICT && bad_any && !err_valid_reg) begin
      err_valid_reg   <= 1'b1;
      err_code_reg    <= bad_code;
      err_channel_reg <= 4'd0;
      err_resp_reg    <= 2'd0;
      err_addr_reg    <= 32'd0;
    end else if (err_clear_cmd) begin
      err_valid_reg   <= 1'b0;
      err_code_reg    <= RTM_ERR_NONE;
      err_channel_reg <= 4'd0;
      err_resp_reg    <= 2'd0;
      err_addr_reg    <= 32'd0;
    end
  end

  // Build the pass configuration ahead of pass_start
  wire pcfg_load = (state_reg == S_SETUP);
  wire [11:0] pass_width = (kind_reg == RTM_PASS_PYR) ? width_reg :
                           stripe_pass ? window_read_width_reg : w_here;
  wire pass_du_zero = (kind_reg == RTM_PASS_SOLVE0) || (kind_reg == RTM_PASS_GRAD) || du_skip;
  wire g_from_memory = (kind_reg != RTM_PASS_SOLVE0) && (kind_reg != RTM_PASS_GRAD);

  always @(posedge clk) begin
    if (!rst_n) begin
      pcfg_reg          <= {RTM_PCFG_W{1'b0}};
      route_rd0_pyr_reg <= 1'b0;
      route_g_mem_reg   <= 1'b0;
    end else if (pcfg_load) begin
      pcfg_reg                          <= {RTM_PCFG_W{1'b0}};
      pcfg_reg[RTM_PCFG_KIND_LSB+:3]    <= kind_reg;
      pcfg_reg[RTM_PCFG_LEVEL_LSB+:3]   <= level_reg;
      pcfg_reg[RTM_PCFG_WIDTH_LSB+:12]  <= pass_width;
      pcfg_reg[RTM_PCFG_HEIGHT_LSB+:12] <= (kind_reg == RTM_PASS_PYR) ? height_reg : h_here;
      pcfg_reg[RTM_PCFG_NLEVELS_LSB+:3] <= nlevels_reg;
      pcfg_reg[RTM_PCFG_TRI_BIT]        <= tri_reg;
      pcfg_reg[RTM_PCFG_COARSEST_BIT]   <= (kind_reg != RTM_PASS_PYR) && (level_reg == nlevels_reg);
      pcfg_reg[RTM_PCFG_OUTPUT_BIT]     <= (level_reg == 3'd1);
      pcfg_reg[RTM_PCFG_DU_ZERO_BIT]    <= pass_du_zero;
      pcfg_reg[RTM_PCFG_G_READ_BIT]     <= (kind_reg == RTM_PASS_PROP) && (level_reg == 3'd1);
      pcfg_reg[RTM_PCFG_K0_LSB+:9]      <= k0_reg;
      pcfg_reg[RTM_PCFG_K1_LSB+:8]      <= k1_reg;
      pcfg_reg[RTM_PCFG_K2_LSB+:8]      <= k2_reg;
      pcfg_reg[RTM_PCFG_P0_LSB+:16]     <= p0_reg;
      pcfg_reg[RTM_PCFG_P1_LSB+:16]     <= p1_reg;
      pcfg_reg[RTM_PCFG_D1_LSB+:16]     <= d1_reg;
      pcfg_reg[RTM_PCFG_ALPHA2_LSB+:16] <= alpha2_reg;
      pcfg_reg[RTM_PCFG_GAIN_LSB+:16]   <= gain_reg;
      route_rd0_pyr_reg                 <= (kind_reg == RTM_PASS_PYR);
      route_g_mem_reg                   <= g_from_memory;

      if (stripe_pass) begin
        pcfg_reg[RTM_PCFG_STRIPED_BIT]     <= 1'b1;
        pcfg_reg[RTM_PCFG_SX0_LSB+:12]     <= window_read_start_reg;
        pcfg_reg[RTM_PCFG_SW_LSB+:12]      <= window_core_width_reg;
        pcfg_reg[RTM_PCFG_CORE_LO_LSB+:12] <= window_core_lo_reg;
        pcfg_reg[RTM_PCFG_CORE_HI_LSB+:12] <= window_core_hi_reg;
      end
    end
  end

  // Register the control pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_start_reg      <= 1'b0;
      dp_clear_reg        <= 1'b0;
      dma_abort_reg       <= 1'b0;
      dma_clear_reg       <= 1'b0;
      dma_count_clear_reg <= 1'b0;
    end else begin
      pass_start_reg      <= (state_reg == S_LAUNCH) && !abort_job && !axi_fail;
      dp_clear_reg        <= (state_reg == S_START) || (state_reg == S_CLEAR);
      dma_abort_reg       <= abort_job || axi_fail;
      dma_clear_reg       <= (state_reg == S_CLEAR);
      dma_count_clear_reg <= (state_reg == S_START);
    end
  end

  // Pack the completion record
  wire [31:0] status_word;

  assign status_word[RTM_CQS_OUTCOME_LSB+:2] = outcome_reg;
  assign status_word[RTM_CQS_SEQ_START] = seq_start_reg;
  assign status_word[RTM_CQS_NO_FLOW] = no_flow_reg;
  assign status_word[RTM_CQS_DEADLINE] = deadline_reg;
  assign status_word[RTM_CQS_DL_LEVEL_LSB+:3] = dl_level_reg;
  assign status_word[RTM_CQS_EARLY_LSB+:8] = {4'd0, early_reg};
  assign status_word[RTM_CQS_DL_PASS_LSB+:8] = dl_pass_reg;
  assign status_word[RTM_CQS_ERR_CODE_LSB+:8] = code_reg;

  assign m_cmpl_valid = (state_reg == S_REPORT);
  assign m_cmpl_data = {
    clamped_reg, wr_bytes_reg, rd_bytes_reg, cycles_reg, passes_reg, status_word, tag_reg
  };

  assign s_desc_ready = (state_reg == S_IDLE) && !err_valid_reg && !abort_cmd;
  assign busy = (state_reg != S_IDLE);
  assign halted = err_valid_reg;
  assign aborting = aborting_reg;
  assign err_valid = err_valid_reg;
  assign err_code = err_code_reg;
  assign err_channel = err_channel_reg;
  assign err_resp = err_resp_reg;
  assign err_addr = err_addr_reg;
  assign dma_abort = dma_abort_reg;
  assign dma_clear = dma_clear_reg;
  assign dma_count_clear = dma_count_clear_reg;
  assign dma_attr = attr_reg;
  assign pcfg = pcfg_reg;
  assign pass_start = pass_start_reg;
  assign dp_clear = dp_clear_reg;
  assign route_rd0_pyr = route_rd0_pyr_reg;
  assign route_g_mem = route_g_mem_reg;

endmodule
