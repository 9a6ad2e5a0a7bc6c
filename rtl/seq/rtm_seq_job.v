// Sequencer job state machine

module rtm_seq_job (
    input wire clk,
    input wire rst_n,

    // Descriptors and completion records
    input  wire        desc_valid,
    output wire        desc_ready,
    input  wire [ 1:0] desc_flags,
    input  wire [ 2:0] desc_levels,
    input  wire [31:0] desc_caps,
    input  wire [31:0] desc_budget,
    output wire        take,
    output wire        cmpl_valid,
    input  wire        cmpl_ready,

    // Engine grant and scratchpad image
    input  wire offer,
    input  wire yield_cmd,
    input  wire spad_fit,
    output wire at_bound,
    output wire yielded,
    output wire preempted,
    output wire saved,
    output wire image_live,
    output wire copy,
    output wire copy_restore,
    output wire copy_a,
    output wire copy_a_du,
    output wire copy_b,

    // Commands and status
    input  wire       abort_cmd,
    input  wire       err_valid,
    output wire       busy,
    output wire       cancel,
    input  wire [10:0] ch_busy,
    input  wire       dma_drained,
    input  wire       dma_err_valid,
    input  wire [3:0] dma_err_channel,

    // Steps of the job
    input wire layout_done,
    input wire bad_any,
    input wire [7:0] bad_code,
    input wire prev_known,
    input wire pass_busy,
    input wire iter_acc_valid,
    input wire stripe_more,
    input wire stripes_left,
    input wire stop_early,
    input wire dl_refused,
    input wire [3:0] level_striped,

    // Step strobes
    output wire layout_start,
    output wire check,
    output wire check_fail,
    output wire plan,
    output wire dl_pick,
    output wire dl_add_first,
    output wire dl_add_zero,
    output wire dl_add_elapsed,
    output wire dl_add_reserve,
    output wire pcfg_load,
    output wire launch,
    output wire launch_pass,
    output wire bytes_add,
    output wire pass_end,
    output wire acc_add,
    output wire acc_split,
    output wire clear,
    output wire stop_count,
    output wire stop_refused,

    // Job and pass fields
    output wire [ 2:0] nlevels,
    output wire [31:0] caps,
    output wire [31:0] budget,
    output wire [ 2:0] kind,
    output wire [ 2:0] level,
    output wire [ 7:0] count,

    // Record fields
    output wire [ 1:0] outcome,
    output wire [ 7:0] code,
    output wire        seq_start,
    output wire        no_flow,
    output wire        deadline,
    output wire [ 2:0] dl_level,
    output wire [ 7:0] dl_pass,
    output wire [ 3:0] early,
    output wire [31:0] passes,
    output wire        aborting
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
  localparam [4:0] S_BOUND = 5'd22;
  localparam [4:0] S_DECIDE = 5'd23;
  localparam [4:0] S_PREEMPTED = 5'd24;
  localparam [4:0] S_COPY = 5'd25;
  localparam [4:0] S_COPY_END = 5'd26;
  localparam [4:0] S_DROP = 5'd27;
  localparam [4:0] S_DL_ADD4 = 5'd28;

  localparam [1:0] SETTLE_CYCLES = 2'd2;

  reg [4:0] state_reg;

  // Job fields that steer the sequence
  reg [1:0] flags_reg;
  reg [2:0] nlevels_reg;
  reg [31:0] caps_reg;
  reg [31:0] budget_reg;

  // Pass progress
  reg [2:0] kind_reg;
  reg [2:0] level_reg;
  reg [7:0] count_reg;
  reg writeout_reg;
  reg [1:0] settle_reg;

  // Pass boundary and scratchpad image
  reg then_plan_reg;
  reg copy_reg;
  reg restore_reg;
  reg saved_reg;
  reg pass_open_reg;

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
                     (state_reg != S_CLEAR) && (state_reg != S_REPORT) &&
                     (state_reg != S_PREEMPTED) && (state_reg != S_DROP);
  wire cmpl_sent = cmpl_valid & cmpl_ready;
  wire abort_job = job_running & abort_cmd;
  wire abort_preempted = (state_reg == S_PREEMPTED) & abort_cmd;
  wire axi_fail = job_running & dma_err_valid & ~abort_cmd;
  wire pass_done = (settle_reg == 2'd0) && (ch_busy == {RTM_NUM_CH{1'b0}});
  wire pass_finished = (state_reg == S_WAIT) && pass_done;

  // Current level and pass kind
  wire [1:0] here = level_reg[1:0] - 2'd1;
  wire [7:0] cap_here = caps_reg[here*8+:8];
  wire striped_here = level_striped[here];
  wire is_iterating_kind = (kind_reg == RTM_PASS_SOLVE0) || (kind_reg == RTM_PASS_SOLVE) ||
                           (kind_reg == RTM_PASS_FINAL);
  wire leaves_du = (kind_reg == RTM_PASS_SOLVE0) || (kind_reg == RTM_PASS_SOLVE);
  wire counted_kind = is_iterating_kind && !stripes_left;
  wire [7:0] count_next = count_reg + 8'd1;

  // Live scratchpad planes before the next pass: G and du of its level once
  // the level has started, and the flow of the level above until it ends
  wire level_started = (kind_reg == RTM_PASS_SOLVE) || (kind_reg == RTM_PASS_FINAL) ||
                       (kind_reg == RTM_PASS_PROP);
  wire spad_level = (level_reg == 3'd3) || (level_reg == 3'd4);
  wire live_a = spad_fit && spad_level && level_started;
  wire live_b = spad_fit && (((level_reg == 3'd2) && (nlevels_reg >= 3'd3)) ||
                             ((level_reg == 3'd3) && (nlevels_reg == 3'd4)));
  wire spill_needed;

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

  // Keep the saved flags of the image planes. A level end, the end of the
  // job, an abort and an error drop them.
  wire level_end = (state_reg == S_PASS_END) &&
                   ((kind_reg == RTM_PASS_FINAL) || (kind_reg == RTM_PASS_PROP) ||
                    (kind_reg == RTM_PASS_ZERO));
  wire saved_clear = take || level_end || (state_reg == S_REPORT) || abort_job ||
                     abort_preempted || axi_fail;
  wire du_write_second = (kind_reg == RTM_PASS_SOLVE) && striped_here && count_reg[0];

  rtm_seq_saved u_saved (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (saved_clear),
      .launch      (launch_pass),
      .kind        (kind_reg),
      .du_second   (du_write_second),
      .spill_end   ((state_reg == S_COPY_END) && !restore_reg),
      .live_a      (live_a),
      .live_b      (live_b),
      .plan        (state_reg == S_COPY),
      .restore     (restore_reg),
      .spill_needed(spill_needed),
      .copy_a      (copy_a),
      .copy_a_du   (copy_a_du),
      .copy_b      (copy_b)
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
      then_plan_reg <= 1'b0;
      copy_reg      <= 1'b0;
      restore_reg   <= 1'b0;
      saved_reg     <= 1'b0;
      pass_open_reg <= 1'b0;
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
            copy_reg      <= 1'b0;
            saved_reg     <= 1'b0;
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
            state_reg <= S_BOUND;
            then_plan_reg <= 1'b0;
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
        S_DL_ADD3: state_reg <= S_DL_ADD4;
        S_DL_ADD4: state_reg <= S_DL_CMP;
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

        S_SETUP: state_reg <= S_LAUNCH;
        S_LAUNCH: begin
          state_reg     <= S_ISSUE;
          pass_open_reg <= 1'b1;
        end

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
            state_reg     <= copy_reg ? S_COPY_END : S_PASS_END;
            pass_open_reg <= 1'b0;
          end
        end

        // Hand the engine over at a pass boundary, spilling a live image first,
        // and restore a saved image before the next pass
        S_BOUND: state_reg <= S_DECIDE;
        S_DECIDE: begin
          if (yield_cmd && spill_needed && !saved_reg) begin
            state_reg   <= S_COPY;
            copy_reg    <= 1'b1;
            restore_reg <= 1'b0;
          end else if (yield_cmd) begin
            // An image whose planes are all saved counts as saved from here
            state_reg <= S_PREEMPTED;
            saved_reg <= image_live;
          end else if (saved_reg) begin
            state_reg   <= S_COPY;
            copy_reg    <= 1'b1;
            restore_reg <= 1'b1;
          end else begin
            state_reg <= then_plan_reg ? S_PLAN : S_SETUP;
          end
        end
        S_PREEMPTED: begin
          if (offer) begin
            state_reg <= S_BOUND;
          end
        end
        S_COPY:  state_reg <= S_LAUNCH;
        S_COPY_END: begin
          state_reg <= S_BOUND;
          copy_reg  <= 1'b0;
          saved_reg <= !restore_reg;
        end

        // End a preempted job at once, with no AXI traffic
        S_DROP: state_reg <= S_REPORT;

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
                kind_reg <= start_kind(caps_reg[(nlevels_reg-3'd1)*8+:8]);
                state_reg <= S_BOUND;
                then_plan_reg <= 1'b1;
              end
            end
            RTM_PASS_GRAD: begin
              kind_reg      <= RTM_PASS_SOLVE;
              state_reg     <= S_BOUND;
              then_plan_reg <= 1'b1;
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
                state_reg <= S_BOUND;
                then_plan_reg <= 1'b1;
              end
            end
          endcase
        end

        // Sum the change of every stripe, then test the whole pass
        S_ACC_WAIT: begin
          if (iter_acc_valid) begin
            state_reg     <= stripe_more ? S_BOUND : S_ACC_SPLIT;
            then_plan_reg <= 1'b0;
          end
        end
        S_ACC_SPLIT: state_reg <= S_ACC_CMP;

        // Stop the level early, close it at a cap of 1 or run the next pass
        S_ACC_CMP: begin
          state_reg     <= S_BOUND;
          then_plan_reg <= 1'b1;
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

        S_CLEAR: begin
          state_reg     <= S_REPORT;
          pass_open_reg <= 1'b0;
          copy_reg      <= 1'b0;
          saved_reg     <= 1'b0;
        end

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
      end else if (abort_preempted) begin
        state_reg   <= S_DROP;
        saved_reg   <= 1'b0;
        outcome_reg <= RTM_OUT_ABORTED;
        code_reg    <= RTM_ERR_NONE;
      end
    end
  end

  // Capture the job
  always @(posedge clk) begin
    if (take) begin
      flags_reg   <= desc_flags;
      nlevels_reg <= desc_levels;
      caps_reg    <= desc_caps;
      budget_reg  <= desc_budget;
    end
  end

  // Stop counting job cycles at the last write response
  wire last_pass = (kind_reg == RTM_PASS_PYR) ? seq_start_reg :
                   (!leaves_du && (kind_reg != RTM_PASS_GRAD) && (level_reg == 3'd1));
  assign stop_count = (pass_finished && last_pass) ||
                      (state_reg == S_VERDICT && bad_any) ||
                      (state_reg == S_CLEAR) || (state_reg == S_DROP);

  // A refused check with nothing to write ends the job after the deadline
  // sum, so the count goes back to the last write response
  assign stop_refused = (state_reg == S_DL_CMP) && dl_refused && (count_reg == 8'd0) &&
                        (level_reg == nlevels_reg);

  // Decode the steps for the other blocks
  assign take = desc_valid & desc_ready;
  assign desc_ready = (state_reg == S_IDLE) && offer && !err_valid && !abort_cmd;
  assign cmpl_valid = (state_reg == S_REPORT);
  assign busy = (state_reg != S_IDLE);
  assign cancel = abort_job | axi_fail;
  assign layout_start = (state_reg == S_START);
  assign check = (state_reg == S_CHECK);
  assign check_fail = (state_reg == S_VERDICT) && bad_any;
  assign plan = (state_reg == S_PLAN);
  assign dl_pick = (state_reg == S_DL_PICK);
  assign dl_add_first = (state_reg == S_DL_ADD1);
  assign dl_add_zero = (state_reg == S_DL_ADD2);
  assign dl_add_elapsed = (state_reg == S_DL_ADD3);
  assign dl_add_reserve = (state_reg == S_DL_ADD4);
  assign pcfg_load = (state_reg == S_SETUP);
  assign launch = (state_reg == S_LAUNCH);
  assign launch_pass = (state_reg == S_LAUNCH) && !copy_reg;
  // Add the traffic of each pass once, also of a pass cut by an abort
  assign bytes_add = (state_reg == S_PASS_END) || (state_reg == S_COPY_END) ||
                     ((state_reg == S_CLEAR) && pass_open_reg);
  // The step from the descriptor check into PYR and the steps between the
  // stripes of a pass are not pass boundaries, so no preemption happens there
  assign at_bound = (state_reg == S_BOUND) && then_plan_reg;
  assign yielded = (state_reg == S_DECIDE) && yield_cmd && !(spill_needed && !saved_reg) && !cancel;
  assign preempted = (state_reg == S_PREEMPTED);
  assign saved = saved_reg;
  assign copy = copy_reg;
  assign copy_restore = restore_reg;
  assign image_live = live_a || live_b;
  assign pass_end = (state_reg == S_PASS_END);
  assign acc_add = (state_reg == S_ACC_WAIT) && iter_acc_valid;
  assign acc_split = (state_reg == S_ACC_SPLIT);
  assign clear = (state_reg == S_CLEAR);

  assign nlevels = nlevels_reg;
  assign caps = caps_reg;
  assign budget = budget_reg;
  assign kind = kind_reg;
  assign level = level_reg;
  assign count = count_reg;
  assign outcome = outcome_reg;
  assign code = code_reg;
  assign seq_start = seq_start_reg;
  assign no_flow = no_flow_reg;
  assign deadline = deadline_reg;
  assign dl_level = dl_level_reg;
  assign dl_pass = dl_pass_reg;
  assign early = early_reg;
  assign passes = passes_reg;
  assign aborting = aborting_reg;

endmodule
