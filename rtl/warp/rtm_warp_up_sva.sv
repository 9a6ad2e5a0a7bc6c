// Warp upsampler checker

module rtm_warp_up_sva #(
    parameter integer DIM_W     = 12,
    parameter integer OUT_DEPTH = 8,
    parameter integer CNT_W     = 4,
    parameter integer FLIGHT_W  = 3
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                fill_write,
    input wire [   DIM_W-1:0] fill_row_reg,
    input wire [   DIM_W-1:0] y_reg,
    input wire                issue,
    input wire                rows_ready,
    input wire                coarsest_reg,
    input wire                s_flow_ready,
    input wire                out_valid,
    input wire                fifo_ready,
    input wire [   CNT_W-1:0] fifo_count,
    input wire [FLIGHT_W-1:0] flight_reg
);

  // Load a coarse row only into the slot of a row no output still needs
  a_fill_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      fill_write |-> fill_row_reg <= (y_reg >> 1) + 1'b1);
  a_issue_rows :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue |-> rows_ready);
  a_coarsest_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) coarsest_reg |-> !s_flow_ready);

  // Keep the output FIFO from overflowing
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid |-> fifo_ready);
  a_out_budget :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      {1'b0, fifo_count} + {{(CNT_W + 1 - FLIGHT_W) {1'b0}}, flight_reg} <= OUT_DEPTH[CNT_W:0]);

endmodule

bind rtm_warp_up rtm_warp_up_sva #(
    .DIM_W    (DIM_W),
    .OUT_DEPTH(OUT_DEPTH),
    .CNT_W    (CNT_W),
    .FLIGHT_W (FLIGHT_W)
) u_up_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .fill_write  (fill_write),
    .fill_row_reg(fill_row_reg),
    .y_reg       (y_reg),
    .issue       (issue),
    .rows_ready  (rows_ready),
    .coarsest_reg(coarsest_reg),
    .s_flow_ready(s_flow_ready),
    .out_valid   (valid_reg[3]),
    .fifo_ready  (fifo_ready),
    .fifo_count  (fifo_count),
    .flight_reg  (flight_reg)
);
