// Sequencer completion record

`include "rtm_widths.vh"

module rtm_seq_report (
    input wire clk,
    input wire rst_n,

    // Job events
    input wire       take,
    input wire       stop,
    input wire       stop_refused,
    input wire       hold,
    input wire       preempt,
    input wire       bytes_add,
    input wire       restore_end,
    input wire       warp_end,
    input wire       check_fail,
    input wire [7:0] check_code,

    // Record fields kept by the job state machine
    input  wire [ 31:0] tag,
    input  wire [  1:0] outcome,
    input  wire [  7:0] code,
    input  wire         seq_start,
    input  wire         no_flow,
    input  wire         deadline,
    input  wire [  2:0] dl_level,
    input  wire [  7:0] dl_pass,
    input  wire [  3:0] early,
    input  wire [ 31:0] passes,
    output wire [ 31:0] cycles,
    output wire [`RTM_CMPL_W-1:0] record,

    // Counters and errors
    input  wire [31:0] warp_clamped,
    input  wire [31:0] dma_rd_bytes,
    input  wire [31:0] dma_wr_bytes,
    input  wire        dma_err_valid,
    input  wire [ 3:0] dma_err_channel,
    input  wire [31:0] dma_err_addr,
    input  wire [ 1:0] dma_err_resp,
    input  wire        err_clear_cmd,
    output wire        err_valid,
    output wire [ 7:0] err_code,
    output wire [ 3:0] err_channel,
    output wire [ 1:0] err_resp,
    output wire [31:0] err_addr
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg counting_reg;
  reg held_reg;
  reg [31:0] cycles_reg;
  reg [31:0] response_cycles_reg;
  reg [31:0] clamped_reg;
  reg [31:0] rd_bytes_reg;
  reg [31:0] wr_bytes_reg;
  reg [31:0] preempts_reg;
  reg [31:0] preempt_cycles_reg;
  reg err_valid_reg;
  reg [7:0] err_code_reg;
  reg [3:0] err_channel_reg;
  reg [1:0] err_resp_reg;
  reg [31:0] err_addr_reg;

  // Count job cycles up to the last write response, split into the cycles
  // the engine works for the job and the cycles it is preempted
  always @(posedge clk) begin
    if (!rst_n) begin
      counting_reg       <= 1'b0;
      cycles_reg         <= 32'd0;
      preempt_cycles_reg <= 32'd0;
    end else if (take) begin
      counting_reg       <= 1'b1;
      cycles_reg         <= 32'd0;
      preempt_cycles_reg <= 32'd0;
    end else if (counting_reg) begin
      if (!hold && cycles_reg != 32'hFFFF_FFFF) begin
        cycles_reg <= cycles_reg + 32'd1;
      end
      if (hold && preempt_cycles_reg != 32'hFFFF_FFFF) begin
        preempt_cycles_reg <= preempt_cycles_reg + 32'd1;
      end
      if (stop) begin
        counting_reg <= 1'b0;
      end

      // End a job refused with nothing to write at its last write response.
      // A job preempted since then resumed only to end, so it counts to here.
      if (stop_refused) begin
        counting_reg <= 1'b0;
        if (!held_reg) begin
          cycles_reg <= response_cycles_reg;
        end
      end
    end
  end

  // Note the count one clock after the last write response of every pass,
  // where a stop at that response leaves it, and whether the job was
  // preempted since. A RESTORE writes no memory and only follows a
  // preemption, so a job refused after it still counts to its end.
  always @(posedge clk) begin
    if (!rst_n || take) begin
      held_reg            <= 1'b0;
      response_cycles_reg <= 32'd0;
    end else if (bytes_add && !restore_end) begin
      held_reg            <= 1'b0;
      response_cycles_reg <= cycles_reg;
    end else if (hold) begin
      held_reg <= 1'b1;
    end
  end

  // Count preemptions
  always @(posedge clk) begin
    if (take) begin
      preempts_reg <= 32'd0;
    end else if (preempt) begin
      preempts_reg <= preempts_reg + 32'd1;
    end
  end

  // Sum clamped samples at the end of every warping pass
  always @(posedge clk) begin
    if (take) begin
      clamped_reg <= 32'd0;
    end else if (warp_end) begin
      clamped_reg <= clamped_reg + warp_clamped;
    end
  end

  // Add the traffic of every pass, which the DMA counts from its launch
  always @(posedge clk) begin
    if (take) begin
      rd_bytes_reg <= 32'd0;
      wr_bytes_reg <= 32'd0;
    end else if (bytes_add) begin
      rd_bytes_reg <= rd_bytes_reg + dma_rd_bytes;
      wr_bytes_reg <= wr_bytes_reg + dma_wr_bytes;
    end
  end

  // Hold the first error until software clears it
  wire capture_axi = dma_err_valid & ~err_valid_reg;
  wire capture_check = check_fail && !err_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_code_reg  <= RTM_ERR_NONE;
    end else if (capture_axi) begin
      err_valid_reg <= 1'b1;
      err_code_reg  <= (dma_err_channel < RTM_CH_WR0) ? RTM_ERR_AXI_READ : RTM_ERR_AXI_WRITE;
    end else if (capture_check) begin
      err_valid_reg <= 1'b1;
      err_code_reg  <= check_code;
    end else if (err_clear_cmd) begin
      err_valid_reg <= 1'b0;
      err_code_reg  <= RTM_ERR_NONE;
    end
  end

  // Keep the AXI details, zero for a failed check and after a clear
  wire detail_zero = !capture_axi && (capture_check || err_clear_cmd);

  always @(posedge clk) begin
    if (!rst_n || detail_zero) begin
      err_channel_reg <= 4'd0;
      err_resp_reg    <= 2'd0;
      err_addr_reg    <= 32'd0;
    end else if (capture_axi) begin
      err_channel_reg <= dma_err_channel;
      err_resp_reg    <= dma_err_resp;
      err_addr_reg    <= dma_err_addr;
    end
  end

  // Pack the completion record
  wire [31:0] status_word;

  assign status_word[RTM_CQS_OUTCOME_LSB+:2] = outcome;
  assign status_word[RTM_CQS_SEQ_START] = seq_start;
  assign status_word[RTM_CQS_NO_FLOW] = no_flow;
  assign status_word[RTM_CQS_DEADLINE] = deadline;
  assign status_word[RTM_CQS_DL_LEVEL_LSB+:3] = dl_level;
  assign status_word[RTM_CQS_EARLY_LSB+:8] = {4'd0, early};
  assign status_word[RTM_CQS_DL_PASS_LSB+:8] = dl_pass;
  assign status_word[RTM_CQS_ERR_CODE_LSB+:8] = code;

  assign record = {
    preempt_cycles_reg,
    preempts_reg,
    clamped_reg,
    wr_bytes_reg,
    rd_bytes_reg,
    cycles_reg,
    passes,
    status_word,
    tag
  };
  assign cycles = cycles_reg;
  assign err_valid = err_valid_reg;
  assign err_code = err_code_reg;
  assign err_channel = err_channel_reg;
  assign err_resp = err_resp_reg;
  assign err_addr = err_addr_reg;

endmodule
