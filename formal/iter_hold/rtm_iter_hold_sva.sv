// Stall hold checker of the solver chain's own logic

`include "rtm_iter_hold_regs.svh"

module rtm_iter_hold_sva #(
    parameter integer HELD_W  = 1,
    parameter integer DELAY_W = 1
) (
    input wire               clk,
    input wire               rst_n,
    input wire               clear,
    input wire               restart,
    input wire               start,
    input wire               advance_next,
    input wire               advance_reg,
    input wire               in_pop,
    input wire               out_s_valid,
    input wire               acc1_valid_reg,
    input wire               acc1_last_reg,
    input wire               delay_wr_en,
    input wire               delay_rd_en,
    input wire [ HELD_W-1:0] held,
    input wire [DELAY_W-1:0] delay_held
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

  wire live = rst_n && !clear && !restart && !start;
  wire stall = live && !advance_reg;

  // Check the enable follows advance_next
  a_enable :
  assert property (@(posedge clk) disable iff (!reset_seen_reg)
      1'b1 |=> advance_reg == $past(live && advance_next));

  // Check no pixel leaves the head, no record enters the output FIFO, and
  // the delay buffer is neither written nor read in a stall
  a_no_pop :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |-> !in_pop);

  a_no_push :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |-> !out_s_valid);

  a_no_delay_write :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |-> !delay_wr_en);

  a_no_delay_read :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |-> !delay_rd_en);

  // Check the held registers keep their values and the accumulator takes no
  // record across a stall
  a_held :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |=> $stable(held));

  a_delay_held :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) stall |=> $stable(delay_held));

  a_no_record :
  assert property (@(posedge clk) disable iff (!reset_seen_reg)
      stall |=> !acc1_valid_reg && !acc1_last_reg);

endmodule

bind rtm_iter_chain rtm_iter_hold_sva #(
    .HELD_W ($bits(`RTM_ITER_HELD)),
    .DELAY_W(3 * DELAY_ADDR_W + 1 + 64 * STAGES)
) u_hold_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .restart       (restart),
    .start         (start),
    .advance_next  (advance_next),
    .advance_reg   (advance_reg),
    .in_pop        (in_pop),
    .out_s_valid   (out_s_valid),
    .acc1_valid_reg(acc1_valid_reg),
    .acc1_last_reg (acc1_last_reg),
    .delay_wr_en   (u_delay.u_ram.wr_en),
    .delay_rd_en   (u_delay.u_ram.rd_en),
    .held          (`RTM_ITER_HELD),
    .delay_held    (`RTM_ITER_DELAY_HELD)
);
