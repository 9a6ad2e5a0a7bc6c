// Stall hold check of the solver chain's own logic

`include "rtm_iter_hold_regs.svh"

module rtm_iter_hold_check #(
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

  // Restart the chain with every clear, as rtm_iter does
  always @(*) begin
    if (clear) assume (restart);
  end

  // Sample the state one clock back. A stall is a clock with the enable low,
  // with neither reset, clear, restart nor start.
  wire               live = rst_n && !clear && !restart && !start;
  wire               stall = live && !advance_reg;
  reg                past_valid_reg = 1'b0;
  reg                stall_reg;
  reg                advance_expect_reg;
  reg  [ HELD_W-1:0] held_last_reg;
  reg  [DELAY_W-1:0] delay_last_reg;

  always @(posedge clk) begin
    past_valid_reg     <= 1'b1;
    stall_reg          <= stall;
    advance_expect_reg <= live && advance_next;
    held_last_reg      <= held;
    delay_last_reg     <= delay_held;
  end

  // Check no pixel leaves the head, no record enters the output FIFO, and
  // the delay buffer is neither written nor read in a stall
  always @(*) begin
    if (stall) begin
      a_no_pop : assert (!in_pop);
      a_no_push : assert (!out_s_valid);
      a_no_delay_write : assert (!delay_wr_en);
      a_no_delay_read : assert (!delay_rd_en);
    end
  end

  // Check the held registers keep their values and the accumulator takes no
  // record across a stall
  always @(*) begin
    if (past_valid_reg) begin
      a_enable : assert (advance_reg == advance_expect_reg);
      if (stall_reg) begin
        a_held : assert (held == held_last_reg);
        a_delay_held : assert (delay_held == delay_last_reg);
        a_no_record : assert (!acc1_valid_reg && !acc1_last_reg);
      end
    end
  end

endmodule

bind rtm_iter_chain rtm_iter_hold_check #(
    .HELD_W ($bits(`RTM_ITER_HELD)),
    .DELAY_W(3 * DELAY_ADDR_W + 1 + 64 * STAGES)
) u_hold_check (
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
