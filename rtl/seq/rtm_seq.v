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

  // Pass progress
  reg [2:0] kind_reg;
  reg [2:0] level_reg;
  reg [7:0] count_reg;
  reg writeout_reg;
  reg [1:0] settle_reg;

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
  reg aborting_reg;

  // Abort and AXI errors end a running job through the drain
  wire job_running = (state_reg != S_IDLE) && (state_reg != S_DRAIN) &&
                     (state_reg != S_CLEAR) && (state_reg != S_REPORT);
  wire take = s_desc_valid & s_desc_ready;
  wire cmpl_sent = m_cmpl_valid & m_cmpl_ready;
  wire abort_job = job_running & abort_cmd;
  wire axi_fail = job_running & dma_err_valid & ~abort_cmd;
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
      .STAGES (STAGES),
      .CHAIN_W(CHAIN_W)
  ) u_stripe (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (take),
      .step      ((state_reg == S_PASS_END) && (kind_reg == RTM_PASS_SOLVE)),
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
      .clear     (state_reg == S_PLAN),
      .add       ((state_reg == S_ACC_WAIT) && iter_acc_valid),
      .change    (iter_acc_sum),
      .split     (state_reg == S_ACC_SPLIT),
      .limit     (limit_here),
      .stop      (stop_early)
  );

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
      .read_start      (window_read_start),
      .read_width      (window_read_width),
      .core_start      (stripe_start),
      .core_width      (window_core_width),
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

  // Measure pass lengths, SOLVE passes for the deadline
  wire [31:0] solve_cycles;

  rtm_seq_timer u_timer (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_begin  ((state_reg == S_LAUNCH) && (stripe_start == 12'd0)),
      .restart     (take || ((state_reg == S_PASS_END) && !is_iterating_kind)),
      .solve_end   ((state_reg == S_PASS_END) && (kind_reg == RTM_PASS_SOLVE) && !stripes_left),
      .final_end   ((state_reg == S_PASS_END) && (kind_reg == RTM_PASS_FINAL)),
      .solve_cycles(solve_cycles)
  );

  // Sum the deadline terms of the planned pass
  wire [31:0] job_cycles;
  wire dl_refused;

  rtm_seq_deadline u_deadline (
      .clk        (clk),
      .pick       (state_reg == S_DL_PICK),
      .add_first  (state_reg == S_DL_ADD1),
      .add_zero   (state_reg == S_DL_ADD2),
      .add_elapsed(state_reg == S_DL_ADD3),
      .nominal    (dl_nominal),
      .measured   ((kind_reg == RTM_PASS_SOLVE) ? solve_cycles : 32'd0),
      .rest       (dl_rest),
      .zero_below (dl_zero_below),
      .elapsed    (job_cycles),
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
            state_reg <= stripe_more ? S_SETUP : S_ACC_SPLIT;
          end
        end
        S_ACC_SPLIT: state_reg <= S_ACC_CMP;

        // Stop the level early, close it at a cap of 1 or run the next pass
        S_ACC_CMP: begin
          state_reg <= S_PLAN;
          if (stop_early) begin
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

  // Stop counting job cycles at the last write response
  wire last_pass = (kind_reg == RTM_PASS_PYR) ? seq_start_reg :
                   (!leaves_du && (kind_reg != RTM_PASS_GRAD) && (level_reg == 3'd1));
  wire stop_count = (pass_finished && last_pass) ||
                    (state_reg == S_VERDICT && bad_any) ||
                    (state_reg == S_DL_CMP && dl_refused && count_reg == 8'd0 &&
                     level_reg == nlevels_reg) ||
                    (state_reg == S_CLEAR);

  // Build the completion record and hold the first error
  wire warp_pass_end = (state_reg == S_PASS_END) &&
                       (kind_reg == RTM_PASS_SOLVE0 || kind_reg == RTM_PASS_GRAD);

  rtm_seq_report u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .take           (take),
      .stop           (stop_count),
      .warp_end       (warp_pass_end),
      .reporting      (state_reg == S_REPORT),
      .check_fail     (state_reg == S_VERDICT && bad_any),
      .check_code     (bad_code),
      .tag            (tag_reg),
      .outcome        (outcome_reg),
      .code           (code_reg),
      .seq_start      (seq_start_reg),
      .no_flow        (no_flow_reg),
      .deadline       (deadline_reg),
      .dl_level       (dl_level_reg),
      .dl_pass        (dl_pass_reg),
      .early          (early_reg),
      .passes         (passes_reg),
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

  // Drive the pass configuration and the control pulses
  wire pcfg_load = (state_reg == S_SETUP);

  rtm_seq_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .take           (take),
      .attr           (s_desc_data[RTM_DESC_ATTR_LSB+:16]),
      .start          (state_reg == S_START),
      .load           (pcfg_load),
      .launch         (state_reg == S_LAUNCH),
      .clear          (state_reg == S_CLEAR),
      .cancel         (abort_job | axi_fail),
      .kind           (kind_reg),
      .level          (level_reg),
      .nlevels        (nlevels_reg),
      .tri_mode       (tri_reg),
      .width          (width_reg),
      .height         (height_reg),
      .level_width    (w_here),
      .level_height   (h_here),
      .stripe         (stripe_pass),
      .du_skip        (du_skip),
      .read_start     (window_read_start),
      .read_width     (window_read_width),
      .core_width     (window_core_width),
      .core_lo        (window_core_lo),
      .core_hi        (window_core_hi),
      .k0             (k0_reg),
      .k1             (k1_reg),
      .k2             (k2_reg),
      .p0             (p0_reg),
      .p1             (p1_reg),
      .d1             (d1_reg),
      .alpha2         (alpha2_reg),
      .gain           (gain_reg),
      .pcfg           (pcfg),
      .route_rd0_pyr  (route_rd0_pyr),
      .route_g_mem    (route_g_mem),
      .pass_start     (pass_start),
      .dp_clear       (dp_clear),
      .dma_abort      (dma_abort),
      .dma_clear      (dma_clear),
      .dma_count_clear(dma_count_clear),
      .dma_attr       (dma_attr)
  );

  assign m_cmpl_valid = (state_reg == S_REPORT);
  assign s_desc_ready = (state_reg == S_IDLE) && !err_valid && !abort_cmd;
  assign busy = (state_reg != S_IDLE);
  assign halted = err_valid;
  assign aborting = aborting_reg;

endmodule
