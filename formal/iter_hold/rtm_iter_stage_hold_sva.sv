// Stall hold checker of one Jacobi stage

`include "rtm_iter_hold_regs.svh"

module rtm_iter_stage_hold_sva #(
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

  // Check from the first reset edge on. A chain of a two-chain build takes
  // its reset, clear and restart from flops of rtm_iter, which power up at
  // any level.
  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  wire stall = rst_n && !restart && !en_reg;

  // Check the enable follows en_next
  a_enable :
  assert property (@(posedge clk) disable iff (!reset_seen_reg)
      1'b1 |=> en_reg == $past(rst_n && !restart && en_next));

  // Check the line buffer is neither written nor read in a stall
  a_no_line_write :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |-> !line_wr_en);

  a_no_line_read :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |-> !line_rd_en);

  // Check every register and output keeps its value across a stall
  a_held :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |=> $stable(held));

  a_outputs :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |=> $stable(outputs));

endmodule

bind rtm_iter_stage rtm_iter_stage_hold_sva #(
    .HELD_W($bits(`RTM_ITER_STAGE_HELD)),
    .OUT_W ($bits(`RTM_ITER_STAGE_OUTPUTS))
) u_hold_sva (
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
