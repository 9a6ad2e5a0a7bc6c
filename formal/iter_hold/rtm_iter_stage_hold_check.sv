// Stall hold check of one Jacobi stage

`include "rtm_iter_hold_regs.svh"

module rtm_iter_stage_hold_check #(
    parameter integer HELD_W = 1,
    parameter integer OUT_W  = 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire              restart,
    input wire              en_next,
    input wire              en_reg,
    input wire              line_wr_en,
    input wire              line_rd_en,
    input wire [HELD_W-1:0] held,
    input wire [ OUT_W-1:0] outputs
);

  // Sample the state one clock back. A stall is a clock with the registered
  // enable low and neither reset nor restart.
  wire              stall = rst_n && !restart && !en_reg;
  reg               past_valid_reg = 1'b0;
  reg               stall_reg;
  reg               en_expect_reg;
  reg  [HELD_W-1:0] held_last_reg;
  reg  [ OUT_W-1:0] outputs_last_reg;

  always @(posedge clk) begin
    past_valid_reg   <= 1'b1;
    stall_reg        <= stall;
    en_expect_reg    <= rst_n && !restart && en_next;
    held_last_reg    <= held;
    outputs_last_reg <= outputs;
  end

  // Check the line buffer is neither written nor read in a stall
  always @(*) begin
    if (stall) begin
      a_no_line_write : assert (!line_wr_en);
      a_no_line_read : assert (!line_rd_en);
    end
  end

  // Check every register and output keeps its value across a stall
  always @(*) begin
    if (past_valid_reg) begin
      a_enable : assert (en_reg == en_expect_reg);
      if (stall_reg) begin
        a_held : assert (held == held_last_reg);
        a_outputs : assert (outputs == outputs_last_reg);
      end
    end
  end

endmodule

bind rtm_iter_stage rtm_iter_stage_hold_check #(
    .HELD_W($bits(`RTM_ITER_STAGE_HELD)),
    .OUT_W ($bits(`RTM_ITER_STAGE_OUTPUTS))
) u_hold_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .restart   (restart),
    .en_next   (en_next),
    .en_reg    (en_reg),
    .line_wr_en(u_lines.wr_en),
    .line_rd_en(u_lines.rd_en),
    .held      (`RTM_ITER_STAGE_HELD),
    .outputs   (`RTM_ITER_STAGE_OUTPUTS)
);
