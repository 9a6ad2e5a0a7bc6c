// Sequencer context scheduler

module rtm_seq_sched (
    input wire clk,
    input wire rst_n,

    // Mode register and context state
    input wire [1:0] sched_mode,
    input wire [1:0] desc_valid,
    input wire [7:0] desc_count,
    input wire [1:0] halted,
    input wire [1:0] busy,
    input wire [1:0] preempted,
    input wire [1:0] abort_cmd,

    // Job steps of each context
    input wire [1:0] take,
    input wire [1:0] at_bound,
    input wire [1:0] yielded,
    input wire [1:0] launch_pass,

    // Engine grant
    output wire [1:0] offer,
    output wire [1:0] yield_cmd,
    output wire       run_ctx,
    output wire [1:0] mode
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Engine states: choose a context, offer it the engine, run its job
  localparam [1:0] SCH_PICK = 2'd0;
  localparam [1:0] SCH_GRANT = 2'd1;
  localparam [1:0] SCH_RUN = 2'd2;

  reg [1:0] state_reg;
  reg owner_reg;
  reg prefer_reg;
  reg [1:0] mode_reg;
  reg [4:0] batch_reg;
  reg [1:0] allow_reg;
  reg [1:0] yield_reg;

  // A context is ready with a preempted job, or with a descriptor that the
  // register file offers only while its completion queue has room
  wire [1:0] ready = ~halted & (preempted | desc_valid);

  wire owner = owner_reg;
  wire other = ~owner_reg;
  wire high_mode = (sched_mode == RTM_SCHED_CTX0_HIGH) || (sched_mode == RTM_SCHED_CTX1_HIGH);
  wire high = (sched_mode == RTM_SCHED_CTX1_HIGH);
  wire low = ~high;

  // Choose among ready contexts when the engine is free
  reg pick_valid;
  reg pick_ctx;

  always @(*) begin
    pick_valid = 1'b0;
    pick_ctx   = prefer_reg;
    if (!high_mode) begin
      if (ready[prefer_reg]) begin
        pick_valid = 1'b1;
        pick_ctx   = prefer_reg;
      end else if (ready[~prefer_reg]) begin
        pick_valid = 1'b1;
        pick_ctx   = ~prefer_reg;
      end
    end else if (preempted[low]) begin
      pick_valid = 1'b1;
      pick_ctx   = ((batch_reg != 5'd0) && ready[high]) ? high : low;
    end else if (ready[high]) begin
      pick_valid = 1'b1;
      pick_ctx   = high;
    end else if (ready[low]) begin
      pick_valid = 1'b1;
      pick_ctx   = low;
    end
  end

  // Preempt the low job at its pass boundary for a ready high context, once
  // the low job has launched a pass since it last got the engine back
  wire other_high = high_mode && (high == other);
  wire preempt = (state_reg == SCH_RUN) && at_bound[owner] && other_high && ready[other] &&
                 allow_reg[owner];

  // The high context runs the jobs it has queued when it takes the engine
  wire [3:0] other_queued = other ? desc_count[7:4] : desc_count[3:0];
  wire [4:0] batch_size = {1'b0, other_queued} + {4'd0, preempted[other]};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= SCH_PICK;
      owner_reg  <= 1'b0;
      prefer_reg <= 1'b0;
      mode_reg   <= RTM_SCHED_EQUAL;
      batch_reg  <= 5'd0;
      yield_reg  <= 2'b00;
    end else begin
      yield_reg <= 2'b00;
      if (preempt) begin
        yield_reg[owner] <= 1'b1;
      end

      // Take the mode at every pass boundary and while the engine is free
      if ((state_reg != SCH_RUN) || at_bound[owner]) begin
        mode_reg <= sched_mode;
      end

      case (state_reg)
        SCH_PICK: begin
          if (pick_valid) begin
            owner_reg <= pick_ctx;
            state_reg <= SCH_GRANT;
          end
        end

        SCH_GRANT: begin
          if (take[owner] || preempted[owner]) begin
            state_reg <= SCH_RUN;
          end else begin
            // Prefer the other context, as at a job end, because run_ctx
            // stays on the context that was offered the engine
            prefer_reg <= other;
            state_reg  <= SCH_PICK;
          end
        end

        SCH_RUN: begin
          if (yielded[owner]) begin
            owner_reg <= other;
            batch_reg <= (batch_size == 5'd0) ? 5'd1 : batch_size;
            state_reg <= SCH_GRANT;
          end else if (!busy[owner]) begin
            // Count the batch down at each job end of the high context
            if (preempted[other] && batch_reg != 5'd0) begin
              batch_reg <= batch_reg - 5'd1;
            end
            prefer_reg <= other;
            state_reg  <= SCH_PICK;
          end
        end

        default: state_reg <= SCH_PICK;
      endcase

      // Close the batch on an abort, after the count updates above. An abort
      // of the high context ends its batch, so a descriptor pushed after it
      // waits for the low job, and one of the low context ends the job that
      // the batch waits on.
      if (abort_cmd[0] || abort_cmd[1]) begin
        batch_reg <= 5'd0;
      end
    end
  end

  // Allow a preemption again once the context launched a pass of its own
  always @(posedge clk) begin
    if (!rst_n) begin
      allow_reg <= 2'b11;
    end else begin
      allow_reg <= (allow_reg & ~yielded) | launch_pass | take;
    end
  end

  assign offer = (state_reg == SCH_GRANT) ? (owner_reg ? 2'b10 : 2'b01) : 2'b00;
  assign yield_cmd = yield_reg;
  assign run_ctx = owner_reg;
  assign mode = mode_reg;

endmodule
