// Context scheduler proof harness

module rtm_seq_sched_fv #(
    parameter integer RETURN_MAX  = 64,
    parameter integer SHORT_STEPS = 0
) (
    input wire clk,
    input wire rst_n,

    // Software on both pages
    input wire [ 1:0] sched_mode,
    input wire [ 1:0] push,
    input wire [ 1:0] desc_shown,
    input wire [ 1:0] abort_cmd,
    input wire [ 1:0] err_clear,
    input wire [ 3:0] desc_flags,
    input wire [ 5:0] desc_levels,
    input wire [15:0] desc_caps,
    input wire [ 1:0] desc_budget,

    // Job steps of both contexts
    input wire [1:0] spad_fit_in,
    input wire [7:0] striped_in,
    input wire [1:0] layout_done,
    input wire [1:0] bad_any,
    input wire [1:0] prev_known,
    input wire [1:0] pass_busy,
    input wire [1:0] stripe_more,
    input wire [1:0] stripes_left,
    input wire [1:0] stop_early,
    input wire [1:0] dl_refused,
    input wire       iter_acc_valid,

    // Memory
    input wire       dma_finish,
    input wire       dma_err,
    input wire [3:0] dma_err_channel
);

  `include "rtm_defs.vh"

  // Start in reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Keep to the modes software can write. Give every descriptor one to four
  // levels, because the free check result stands for a refused descriptor.
  always @(*) begin
    assume (sched_mode != 2'd3);
    assume (desc_levels[2:0] >= 3'd1 && desc_levels[2:0] <= 3'd4);
    assume (desc_levels[5:3] >= 3'd1 && desc_levels[5:3] <= 3'd4);
  end

  // Let the covers reach their cases in fewer steps: every job step that the
  // harness drives and every pass take one clock
  always @(*) begin
    if (SHORT_STEPS != 0) begin
      assume (layout_done == 2'b11 && pass_busy == 2'b00);
      assume (desc_budget == 2'b00 && stripe_more == 2'b00 && stop_early == 2'b00);
      assume (iter_acc_valid && dma_finish && !dma_err);
    end
  end

  wire [1:0] offer;
  wire [1:0] yield_cmd;
  wire run_ctx;

  wire [1:0] take;
  wire [1:0] at_bound;
  wire [1:0] yielded;
  wire [1:0] launch_pass;
  wire [1:0] launch;
  wire [1:0] busy;
  wire [1:0] preempted;
  wire [1:0] copy;
  wire [1:0] copy_restore;
  wire [1:0] cancel;
  wire [1:0] clear;
  wire [1:0] pass_end;
  wire [1:0] check_fail;
  wire [1:0] aborting;
  wire [1:0] desc_valid;
  wire [1:0] halted;
  wire [2:0] kind[0:1];
  wire [2:0] level[0:1];
  wire [2:0] nlevels[0:1];
  wire [7:0] count[0:1];
  reg [3:0] queued_reg[0:1];

  // Model memory: a launched pass keeps the port busy until its last
  // response, and an error response comes only while one is outstanding
  reg outstanding_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
    end else if (launch != 2'b00) begin
      outstanding_reg <= 1'b1;
    end else if (dma_finish) begin
      outstanding_reg <= 1'b0;
    end
  end

  wire dma_err_valid = dma_err && outstanding_reg;
  wire [10:0] ch_busy = {10'd0, outstanding_reg};

  rtm_seq_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .sched_mode (sched_mode),
      .desc_valid (desc_valid),
      .desc_count ({queued_reg[1], queued_reg[0]}),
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
      .mode       ()
  );

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_ctx
      wire owner = (run_ctx == c[0]);

      // Count the queued descriptors, emptied by an abort
      always @(posedge clk) begin
        if (!rst_n || abort_cmd[c]) begin
          queued_reg[c] <= 4'd0;
        end else begin
          queued_reg[c] <= queued_reg[c] + {3'd0, push[c] && (queued_reg[c] != 4'd8)} -
                           {3'd0, take[c]};
        end
      end

      assign desc_valid[c] = desc_shown[c] && (queued_reg[c] != 4'd0);

      // Halt on an error until a clear while idle
      reg halted_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          halted_reg <= 1'b0;
        end else if (check_fail[c] || (dma_err_valid && owner)) begin
          halted_reg <= 1'b1;
        end else if (err_clear[c] && !busy[c]) begin
          halted_reg <= 1'b0;
        end
      end

      assign halted[c] = halted_reg;

      // Keep the scratchpad fit and stripes of each job
      reg spad_fit_reg;
      reg [3:0] striped_reg;
      always @(posedge clk) begin
        if (take[c]) begin
          spad_fit_reg <= spad_fit_in[c];
          striped_reg  <= striped_in[c*4+:4];
        end
      end

      // Give each level a cap of up to three passes
      wire [31:0] caps = {
        6'd0, desc_caps[c*8+6+:2], 6'd0, desc_caps[c*8+4+:2],
        6'd0, desc_caps[c*8+2+:2], 6'd0, desc_caps[c*8+:2]
      };

      /* verilator lint_off PINCONNECTEMPTY */
      rtm_seq_job u_job (
          .clk            (clk),
          .rst_n          (rst_n),
          .desc_valid     (desc_valid[c]),
          .desc_ready     (),
          .desc_flags     (desc_flags[c*2+:2]),
          .desc_levels    (desc_levels[c*3+:3]),
          .desc_caps      (caps),
          .desc_budget    ({31'd0, desc_budget[c]}),
          .take           (take[c]),
          .cmpl_valid     (),
          .cmpl_ready     (1'b1),
          .offer          (offer[c]),
          .yield_cmd      (yield_cmd[c]),
          .spad_fit       (spad_fit_reg),
          .at_bound       (at_bound[c]),
          .yielded        (yielded[c]),
          .preempted      (preempted[c]),
          .saved          (),
          .copy           (copy[c]),
          .copy_restore   (copy_restore[c]),
          .copy_a         (),
          .copy_b         (),
          .abort_cmd      (abort_cmd[c]),
          .err_valid      (halted[c]),
          .busy           (busy[c]),
          .cancel         (cancel[c]),
          .ch_busy        (ch_busy),
          .dma_drained    (!outstanding_reg),
          .dma_err_valid  (dma_err_valid && owner),
          .dma_err_channel(dma_err_channel),
          .layout_done    (layout_done[c]),
          .bad_any        (bad_any[c]),
          .bad_code       (RTM_ERR_SIZE),
          .prev_known     (prev_known[c]),
          .pass_busy      (pass_busy[c]),
          .iter_acc_valid (iter_acc_valid && owner),
          .stripe_more    (stripe_more[c]),
          .stripes_left   (stripes_left[c]),
          .stop_early     (stop_early[c]),
          .dl_refused     (dl_refused[c]),
          .level_striped  (striped_reg),
          .layout_start   (),
          .check          (),
          .check_fail     (check_fail[c]),
          .plan           (),
          .dl_pick        (),
          .dl_add_first   (),
          .dl_add_zero    (),
          .dl_add_elapsed (),
          .dl_add_reserve (),
          .pcfg_load      (),
          .launch         (launch[c]),
          .launch_pass    (launch_pass[c]),
          .bytes_add      (),
          .pass_end       (pass_end[c]),
          .acc_add        (),
          .acc_split      (),
          .clear          (clear[c]),
          .stop_count     (),
          .nlevels        (nlevels[c]),
          .caps           (),
          .budget         (),
          .kind           (kind[c]),
          .level          (level[c]),
          .count          (count[c]),
          .outcome        (),
          .code           (),
          .seq_start      (),
          .no_flow        (),
          .deadline       (),
          .dl_level       (),
          .dl_pass        (),
          .early          (),
          .passes         (),
          .aborting       (aborting[c])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // Follow both contexts from their own steps
  reg [1:0] holding_reg;
  reg [1:0] suspended_reg;
  reg [1:0] open_reg;
  reg [1:0] copy_open_reg;
  reg [1:0] dead_reg;
  reg [1:0] clobbered_reg;
  reg [1:0] progress_reg;
  reg [1:0] copy_prev_reg;
  reg [1:0] clear_prev_reg;
  reg [1:0] at_bound_prev_reg;
  reg run_prev_reg;
  reg rst_prev_reg;
  reg outstanding_prev_reg;
  reg [1:0] open_prev_reg;

  wire [1:0] resume = offer & suspended_reg;
  wire [1:0] copy_end = copy_prev_reg & ~copy & ~clear_prev_reg;
  wire [1:0] restore_end = copy_end & copy_restore;
  wire [1:0] spill_end = copy_end & ~copy_restore;

  // Derive the live image of each job at the boundary before its next pass:
  // A(n) once level n has launched a pass, and B(n+1) while level n+1 is a
  // scratchpad level of the job
  reg [2:0] launched_level_reg[0:1];
  reg [1:0] saved_g_reg;
  reg [1:0] saved_du_reg;
  reg [1:0] saved_b_reg;
  wire [1:0] live_a;
  wire [1:0] live_b;
  wire [1:0] image_saved;
  wire [1:0] at_risk;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_image
      wire [2:0] next_level = level[c];
      wire scratch_level = (next_level == 3'd3) || (next_level == 3'd4);
      wire scratch_above = ((next_level == 3'd2) || (next_level == 3'd3)) &&
                           (next_level + 3'd1 <= nlevels[c]);
      assign live_a[c] = g_ctx[c].spad_fit_reg && scratch_level &&
                         (launched_level_reg[c] == next_level);
      assign live_b[c] = g_ctx[c].spad_fit_reg && scratch_above;
      assign image_saved[c] = (!live_a[c] || (saved_g_reg[c] && saved_du_reg[c])) &&
                              (!live_b[c] || saved_b_reg[c]);
      assign at_risk[c] = busy[c] && !dead_reg[c] && (live_a[c] || live_b[c]) && !image_saved[c];

      // Find the planes that the launched pass writes. The last pass of a
      // level drops every flag, because its end clears them and no boundary
      // lies between its launch and its end.
      wire last_of_level = (kind[c] == RTM_PASS_FINAL) || (kind[c] == RTM_PASS_PROP) ||
                           (kind[c] == RTM_PASS_ZERO);
      wire second_du = (kind[c] == RTM_PASS_SOLVE) && g_ctx[c].striped_reg[next_level[1:0]-2'd1] &&
                       count[c][0];
      wire writes_g = (kind[c] == RTM_PASS_SOLVE0) || (kind[c] == RTM_PASS_GRAD);
      wire writes_du = ((kind[c] == RTM_PASS_SOLVE0) || (kind[c] == RTM_PASS_SOLVE) ||
                        (kind[c] == RTM_PASS_FINAL) || (kind[c] == RTM_PASS_PROP) ||
                        (kind[c] == RTM_PASS_ZERO)) && !second_du;

      // Set the flags of the live planes at the end of a SPILL, and clear
      // them as passes write the planes
      always @(posedge clk) begin
        if (!rst_n || take[c] || dead_reg[c]) begin
          launched_level_reg[c] <= 3'd0;
          saved_g_reg[c]        <= 1'b0;
          saved_du_reg[c]       <= 1'b0;
          saved_b_reg[c]        <= 1'b0;
        end else if (launch_pass[c]) begin
          launched_level_reg[c] <= next_level;
          if (last_of_level) begin
            saved_g_reg[c]  <= 1'b0;
            saved_du_reg[c] <= 1'b0;
            saved_b_reg[c]  <= 1'b0;
          end else begin
            if (writes_g) saved_g_reg[c] <= 1'b0;
            if (writes_du) saved_du_reg[c] <= 1'b0;
          end
        end else if (spill_end[c]) begin
          if (live_a[c]) begin
            saved_g_reg[c]  <= 1'b1;
            saved_du_reg[c] <= 1'b1;
          end
          if (live_b[c]) saved_b_reg[c] <= 1'b1;
        end
      end

      // Follow the engine, the passes and the image of the job
      always @(posedge clk) begin
        if (!rst_n) begin
          holding_reg[c]   <= 1'b0;
          suspended_reg[c] <= 1'b0;
          open_reg[c]      <= 1'b0;
          copy_open_reg[c] <= 1'b0;
          dead_reg[c]      <= 1'b0;
          clobbered_reg[c] <= 1'b0;
          progress_reg[c]  <= 1'b0;
        end else begin
          holding_reg[c] <= take[c] || (resume[c] && !abort_cmd[c]) ||
                            (holding_reg[c] && busy[c] && !yielded[c]);
          suspended_reg[c] <= yielded[c] || (suspended_reg[c] && !offer[c] && !abort_cmd[c]);
          open_reg[c] <= launch[c] || (open_reg[c] && !pass_end[c] && !copy_end[c] && !clear[c]);
          copy_open_reg[c] <= (launch[c] && copy[c]) || (copy_open_reg[c] && copy[c]);
          dead_reg[c] <= !take[c] && (dead_reg[c] || cancel[c] || (abort_cmd[c] && busy[c]));
          clobbered_reg[c] <= !take[c] && !dead_reg[c] && !restore_end[c] &&
                              (clobbered_reg[c] || (launch[1-c] && busy[c] &&
                                                    (live_a[c] || live_b[c])));
          progress_reg[c] <= !take[c] && !yielded[c] && (progress_reg[c] || launch_pass[c]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    copy_prev_reg        <= rst_n ? copy : 2'b00;
    clear_prev_reg       <= rst_n ? clear : 2'b00;
    at_bound_prev_reg    <= rst_n ? at_bound : 2'b00;
    run_prev_reg         <= run_ctx;
    rst_prev_reg         <= rst_n;
    outstanding_prev_reg <= outstanding_reg;
    open_prev_reg        <= open_reg;
  end

  // Fix the batch of the other context at each preemption and count it
  // down at every job the other context starts or resumes, until the
  // preempted job resumes. An abort of the other context in the clock of the
  // decision empties its queue, and the scheduler then still grants a batch
  // of one.
  reg [1:0] abort_prev_reg;
  reg [1:0] batch_open_reg;
  reg [3:0] batch_left_reg[0:1];
  reg [1:0] batch_abort_reg;

  always @(posedge clk) begin
    abort_prev_reg <= rst_n ? abort_cmd : 2'b00;
  end

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_batch
      wire other_start = take[1-c] || resume[1-c];
      wire [3:0] fixed = queued_reg[1-c] + {3'd0, suspended_reg[1-c]};

      always @(posedge clk) begin
        if (!rst_n) begin
          batch_open_reg[c] <= 1'b0;
          batch_left_reg[c] <= 4'd0;
        end else if (yielded[c]) begin
          batch_open_reg[c] <= 1'b1;
          batch_left_reg[c] <= (fixed == 4'd0 && abort_prev_reg[1-c]) ? 4'd1 : fixed;
        end else if (!suspended_reg[c] || resume[c]) begin
          batch_open_reg[c] <= 1'b0;
        end else if (batch_open_reg[c] && other_start && batch_left_reg[c] != 4'd0) begin
          batch_left_reg[c] <= batch_left_reg[c] - 4'd1;
        end
      end

      // Keep the fixed batch and the jobs started in it for the covers
      reg [3:0] fixed_reg;
      reg [3:0] started_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          fixed_reg   <= 4'd0;
          started_reg <= 4'd0;
        end else if (yielded[c]) begin
          fixed_reg   <= fixed;
          started_reg <= 4'd0;
        end else if (batch_open_reg[c] && other_start && started_reg != 4'd15) begin
          started_reg <= started_reg + 4'd1;
        end
      end

      // Note an abort of the other context from the clock in which the job
      // gives up the engine until it resumes
      always @(posedge clk) begin
        if (!rst_n) begin
          batch_abort_reg[c] <= 1'b0;
        end else if (yielded[c]) begin
          batch_abort_reg[c] <= abort_cmd[1-c];
        end else if (!suspended_reg[c] || resume[c]) begin
          batch_abort_reg[c] <= 1'b0;
        end else if (abort_cmd[1-c]) begin
          batch_abort_reg[c] <= 1'b1;
        end
      end
    end
  endgenerate

  // Count the cycles from the return of the engine to the first pass of the
  // job that is not a RESTORE, outside the cycles its RESTORE is in flight
  reg [1:0] returning_reg;
  reg [6:0] return_cycles_reg[0:1];

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_return
      always @(posedge clk) begin
        if (!rst_n) begin
          returning_reg[c]     <= 1'b0;
          return_cycles_reg[c] <= 7'd0;
        end else if (resume[c] && !abort_cmd[c]) begin
          returning_reg[c]     <= 1'b1;
          return_cycles_reg[c] <= 7'd1;
        end else if (launch_pass[c] || !busy[c] || dead_reg[c] || cancel[c]) begin
          returning_reg[c] <= 1'b0;
        end else if (returning_reg[c] && !copy_open_reg[c] &&
                     return_cycles_reg[c] != 7'd127) begin
          return_cycles_reg[c] <= return_cycles_reg[c] + 7'd1;
        end
      end
    end
  endgenerate

  // Check both contexts
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_check
      always @(*) begin
        if (past_valid_reg && rst_n) begin
          // Switch the engine only at a boundary with nothing outstanding
          a_hold_owner : assert (!holding_reg[c] || run_ctx == c[0]);
          if (launch[c]) a_launch_holder : assert (holding_reg[c] && !outstanding_reg);
          if (offer[c]) a_offer_free : assert (!holding_reg[1-c] && !outstanding_reg &&
                                               open_reg == 2'b00);
          if (yielded[c]) a_yield_boundary : assert (at_bound_prev_reg[c] && !open_reg[c] &&
                                                     !outstanding_reg);

          // Resume a preempted job before a new descriptor
          if (take[c]) a_preempted_first : assert (!suspended_reg[c]);

          // Save a live image before the other context runs a pass
          if (launch[1-c]) a_image_saved : assert (!at_risk[c]);

          // Restore before any other pass on a scratchpad the other context used
          if (launch[c] && !(copy[c] && copy_restore[c]))
            a_restore_first : assert (!clobbered_reg[c]);

          // Bound the batch, end it at an abort of the other context, and
          // launch a pass between two preemptions
          if (batch_open_reg[c] && g_batch[c].other_start) a_batch_bound : assert (batch_left_reg[c] != 4'd0);
          if (batch_abort_reg[c]) a_batch_abort : assert (!g_batch[c].other_start);
          if (yielded[c]) a_pass_between : assert (progress_reg[c]);
          if (returning_reg[c]) a_return_bound : assert (return_cycles_reg[c] <= RETURN_MAX);

          // Keep the port idle while the copy flag is up without a launched copy
          if (copy[c] && !copy_open_reg[c]) a_copy_idle : assert (!outstanding_reg);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (past_valid_reg && rst_n) begin
      a_hold_one : assert (holding_reg != 2'b11);
      if (rst_prev_reg && run_ctx != run_prev_reg)
        a_switch_quiet : assert (!outstanding_prev_reg && open_prev_reg == 2'b00);
    end
  end

  // Mark the cases the covers look for
  reg [1:0] batch_guard_reg;
  reg [1:0] grant_abort_reg;
  reg [1:0] restored_reg;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_mark
      always @(posedge clk) begin
        if (!rst_n) begin
          batch_guard_reg[c] <= 1'b0;
          grant_abort_reg[c] <= 1'b0;
          restored_reg[c]    <= 1'b0;
        end else begin
          if (yielded[c]) begin
            batch_guard_reg[c] <= (g_batch[c].fixed == 4'd0) && abort_prev_reg[1-c];
          end
          grant_abort_reg[c] <= (offer[c] && suspended_reg[c] && abort_cmd[c]) ||
                                (grant_abort_reg[c] && busy[c]);
          restored_reg[c] <= restore_end[c] || (restored_reg[c] && !launch_pass[c] && !take[c]);
        end
      end
    end
  endgenerate

  // Show each kind of preemption and return of context 0, full batches, the
  // abort cases at the grant and at the copy decision, and the return after
  // an abort during a batch
  wire batch_closed_end = (u_sched.state_reg == 2'd2) && !run_ctx && !busy[0] && preempted[1] &&
                          (u_sched.batch_reg == 5'd0);

  always @(*) begin
    if (past_valid_reg && rst_n) begin
      c_preempt_empty : cover (yielded[0] && !live_a[0] && !live_b[0]);
      c_preempt_live_a : cover (yielded[0] && live_a[0] && live_b[0]);
      c_preempt_live_b : cover (yielded[0] && !live_a[0] && live_b[0]);
      c_restore_then_pass : cover (launch_pass[0] && restored_reg[0] && returning_reg[0]);
      c_spill_keep : cover (launch[0] && copy[0] && copy_restore[0] && !returning_reg[0]);
      c_batch_two : cover (resume[0] && batch_left_reg[0] == 4'd0 && g_batch[0].fixed_reg == 4'd2);
      c_batch_own : cover (resume[1] && batch_open_reg[0]);
      c_return : cover (returning_reg[0] && launch_pass[0]);
      c_copy_drain : cover (copy[0] && !copy_open_reg[0] && aborting[0]);
      c_grant_abort : cover (grant_abort_reg[0] && batch_closed_end);
      c_batch_guard : cover (batch_open_reg[0] && batch_guard_reg[0] && take[1]);
      c_batch_abort : cover (resume[0] && batch_abort_reg[0] && desc_valid[1] &&
                             g_batch[0].fixed_reg == 4'd2 && g_batch[0].started_reg == 4'd1);
    end
  end

endmodule
