// Context scheduler checker

module rtm_seq_sched_sva #(
    parameter integer RETURN_MAX = 64
) (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] offer,
    input wire       run_ctx,
    input wire [1:0] take,
    input wire [1:0] at_bound,
    input wire [1:0] yielded,
    input wire [1:0] launch,
    input wire [1:0] launch_pass,
    input wire [1:0] pass_end,
    input wire [1:0] copy,
    input wire [1:0] restore,
    input wire [1:0] clear,
    input wire [1:0] cancel,
    input wire [1:0] busy,
    input wire [1:0] abort_cmd,
    input wire [7:0] desc_count,
    input wire [10:0] ch_busy,
    input wire       dma_drained,
    input wire [1:0] spad_fit,
    input wire [2:0] kind_0,
    input wire [2:0] kind_1,
    input wire [2:0] level_0,
    input wire [2:0] level_1,
    input wire [2:0] nlevels_0,
    input wire [2:0] nlevels_1,
    input wire [1:0] stripe,
    input wire [1:0] count_odd
);

  // The shared definitions hold many constants this checker does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [2:0] kind[0:1];
  wire [2:0] level[0:1];
  wire [2:0] nlevels[0:1];
  wire [3:0] queued[0:1];

  assign kind[0] = kind_0;
  assign kind[1] = kind_1;
  assign level[0] = level_0;
  assign level[1] = level_1;
  assign nlevels[0] = nlevels_0;
  assign nlevels[1] = nlevels_1;
  assign queued[0] = desc_count[3:0];
  assign queued[1] = desc_count[7:4];

  wire outstanding = !dma_drained || (ch_busy != 11'd0);

  // Note the reset level at the previous edge. A property that compares with
  // a past value is disabled while it is low, because at the first edge after
  // a reset the past sample holds the state from before the reset edge.
  reg running_reg;

  initial running_reg = 1'b0;

  always @(posedge clk) running_reg <= rst_n;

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
  reg [1:0] abort_prev_reg;

  wire [1:0] resume = offer & suspended_reg;
  wire [1:0] copy_end = copy_prev_reg & ~copy & ~clear_prev_reg;
  wire [1:0] restore_end = copy_end & restore;
  wire [1:0] spill_end = copy_end & ~restore;

  always @(posedge clk) begin
    copy_prev_reg  <= rst_n ? copy : 2'b00;
    clear_prev_reg <= rst_n ? clear : 2'b00;
    abort_prev_reg <= rst_n ? abort_cmd : 2'b00;
  end

  // Derive the live image of each job at the boundary before its next pass,
  // with a saved flag for each plane
  reg [2:0] launched_level_reg[0:1];
  reg [1:0] saved_g_reg;
  reg [1:0] saved_du_reg;
  reg [1:0] saved_b_reg;
  wire [1:0] live_a;
  wire [1:0] live_b;
  wire [1:0] at_risk;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_ctx
      wire [2:0] next_level = level[c];
      wire scratch_level = (next_level == 3'd3) || (next_level == 3'd4);
      wire scratch_above = ((next_level == 3'd2) || (next_level == 3'd3)) &&
                           (next_level + 3'd1 <= nlevels[c]);
      wire image_saved = (!live_a[c] || (saved_g_reg[c] && saved_du_reg[c])) &&
                         (!live_b[c] || saved_b_reg[c]);

      assign live_a[c] = spad_fit[c] && scratch_level && (launched_level_reg[c] == next_level);
      assign live_b[c] = spad_fit[c] && scratch_above;
      assign at_risk[c] = busy[c] && !dead_reg[c] && (live_a[c] || live_b[c]) && !image_saved;

      // Find the planes that the launched pass writes. The last pass of a
      // level drops every flag, because its end clears them and no boundary
      // lies between its launch and its end.
      wire last_of_level = (kind[c] == RTM_PASS_FINAL) || (kind[c] == RTM_PASS_PROP) ||
                           (kind[c] == RTM_PASS_ZERO);
      wire second_du = stripe[c] && count_odd[c];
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

      // Fix the batch of the other context at each preemption and count it
      // down at every job the other context starts or resumes, until the
      // preempted job resumes. An abort of the other context in the clock of
      // the decision empties its queue, and the scheduler then still grants
      // a batch of one.
      wire other_start = take[1-c] || resume[1-c];
      wire [3:0] fixed = queued[1-c] + {3'd0, suspended_reg[1-c]};
      reg batch_open_reg;
      reg [3:0] batch_left_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          batch_open_reg <= 1'b0;
          batch_left_reg <= 4'd0;
        end else if (yielded[c]) begin
          batch_open_reg <= 1'b1;
          batch_left_reg <= (fixed == 4'd0 && abort_prev_reg[1-c]) ? 4'd1 : fixed;
        end else if (!suspended_reg[c] || resume[c]) begin
          batch_open_reg <= 1'b0;
        end else if (batch_open_reg && other_start && batch_left_reg != 4'd0) begin
          batch_left_reg <= batch_left_reg - 4'd1;
        end
      end

      // Note an abort of the other context from the clock in which the job
      // gives up the engine until it resumes
      reg batch_abort_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          batch_abort_reg <= 1'b0;
        end else if (yielded[c]) begin
          batch_abort_reg <= abort_cmd[1-c];
        end else if (!suspended_reg[c] || resume[c]) begin
          batch_abort_reg <= 1'b0;
        end else if (abort_cmd[1-c]) begin
          batch_abort_reg <= 1'b1;
        end
      end

      // Count the cycles from the return of the engine to the first pass of
      // the job that is not a RESTORE, outside the cycles of its RESTORE
      reg returning_reg;
      reg [6:0] return_cycles_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          returning_reg     <= 1'b0;
          return_cycles_reg <= 7'd0;
        end else if (resume[c] && !abort_cmd[c]) begin
          returning_reg     <= 1'b1;
          return_cycles_reg <= 7'd1;
        end else if (launch_pass[c] || !busy[c] || dead_reg[c] || cancel[c]) begin
          returning_reg <= 1'b0;
        end else if (returning_reg && !copy_open_reg[c] && return_cycles_reg != 7'd127) begin
          return_cycles_reg <= return_cycles_reg + 7'd1;
        end
      end

      // Switch the engine only at a boundary with nothing outstanding
      a_hold_owner :
      assert property (@(posedge clk) disable iff (!rst_n) holding_reg[c] |-> run_ctx == c[0]);
      a_launch_holder :
      assert property (@(posedge clk) disable iff (!rst_n)
          launch[c] |-> holding_reg[c] && !outstanding);
      a_offer_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          offer[c] |-> !holding_reg[1-c] && !outstanding && open_reg == 2'b00);
      a_yield_boundary :
      assert property (@(posedge clk) disable iff (!rst_n || !running_reg)
          yielded[c] |-> $past(at_bound[c]) && !open_reg[c] && !outstanding);

      // Resume a preempted job before a new descriptor
      a_preempted_first :
      assert property (@(posedge clk) disable iff (!rst_n) take[c] |-> !suspended_reg[c]);

      // Save a live image before the other context runs a pass
      a_image_saved :
      assert property (@(posedge clk) disable iff (!rst_n) launch[1-c] |-> !at_risk[c]);

      // Restore before any other pass on a scratchpad the other context used
      a_restore_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          launch[c] && !(copy[c] && restore[c]) |-> !clobbered_reg[c]);

      // Bound the batch, end it at an abort of the other context, and launch
      // a pass between two preemptions
      a_batch_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          batch_open_reg && other_start |-> batch_left_reg != 4'd0);
      a_batch_abort :
      assert property (@(posedge clk) disable iff (!rst_n) batch_abort_reg |-> !other_start);
      a_pass_between :
      assert property (@(posedge clk) disable iff (!rst_n) yielded[c] |-> progress_reg[c]);
      a_return_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          returning_reg |-> return_cycles_reg <= 7'(RETURN_MAX));

      // Keep the port idle while the copy flag is up without a launched copy
      a_copy_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          copy[c] && !copy_open_reg[c] |-> !outstanding);
    end
  endgenerate

  a_hold_one :
  assert property (@(posedge clk) disable iff (!rst_n) holding_reg != 2'b11);
  a_switch_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !running_reg)
      !$stable(run_ctx) |-> $past(!outstanding && open_reg == 2'b00));

endmodule

bind rtm_seq rtm_seq_sched_sva u_seq_sched_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .offer      (offer),
    .run_ctx    (run_ctx),
    .take       (take),
    .at_bound   (at_bound),
    .yielded    (yielded),
    .launch     (launch),
    .launch_pass(launch_pass),
    .pass_end   ({g_ctx[1].u_ctx.pass_end, g_ctx[0].u_ctx.pass_end}),
    .copy       (copy),
    .restore    (restore),
    .clear      (clear),
    .cancel     (cancel),
    .busy       (busy),
    .abort_cmd  (abort_cmd),
    .desc_count (desc_count),
    .ch_busy    (ch_busy),
    .dma_drained(dma_drained),
    .spad_fit   ({g_ctx[1].u_ctx.spad_fit, g_ctx[0].u_ctx.spad_fit}),
    .kind_0     (pass_setup[0][RTM_SETUP_KIND_LSB+:3]),
    .kind_1     (pass_setup[1][RTM_SETUP_KIND_LSB+:3]),
    .level_0    (pass_setup[0][RTM_SETUP_LEVEL_LSB+:3]),
    .level_1    (pass_setup[1][RTM_SETUP_LEVEL_LSB+:3]),
    .nlevels_0  (pass_setup[0][RTM_SETUP_NLEVELS_LSB+:3]),
    .nlevels_1  (pass_setup[1][RTM_SETUP_NLEVELS_LSB+:3]),
    .stripe     ({pass_setup[1][RTM_SETUP_STRIPE_BIT], pass_setup[0][RTM_SETUP_STRIPE_BIT]}),
    .count_odd  ({g_ctx[1].u_ctx.count[0], g_ctx[0].u_ctx.count[0]})
);
