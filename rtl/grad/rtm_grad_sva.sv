// Gradient unit checker

`include "rtm_widths.vh"

module rtm_grad_sva #(
    parameter integer PCFG_W  = `RTM_PCFG_W,
    parameter integer TUPLE_W = 48,
    parameter integer G_W     = 64
) (
    input wire               clk,
    input wire               rst_n,
    input wire               clear,
    // Only the pass size is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ PCFG_W-1:0] pcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire               in_open_reg,
    input wire [        1:0] v_state_reg,
    input wire               t6_valid,
    input wire               advance,
    input wire               s_luma_valid,
    input wire               s_luma_ready,
    input wire [TUPLE_W-1:0] s_luma_data,
    input wire               s_luma_eol,
    input wire               s_luma_eof,
    input wire               m_grad_valid,
    input wire               m_grad_ready,
    input wire [    G_W-1:0] m_grad_data,
    input wire               m_grad_eol,
    input wire               m_grad_eof
);

  localparam integer DIM_W = 12;
  localparam integer WIDTH_LSB = 6;
  localparam integer HEIGHT_LSB = 18;
  localparam [1:0] STATE_RUN = 2'd1;

  wire [DIM_W-1:0] width = pcfg[WIDTH_LSB+:DIM_W];
  wire [DIM_W-1:0] height = pcfg[HEIGHT_LSB+:DIM_W];

  // Check both streams against the pass size
  rtm_stream_sva #(
      .DATA_W    (TUPLE_W),
      .DIM_W     (DIM_W),
      .CHECK_DIMS(1)
  ) u_luma_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_luma_valid),
      .ready    (s_luma_ready),
      .data     (s_luma_data),
      .eol      (s_luma_eol),
      .eof      (s_luma_eof),
      .row_items(width),
      .rows     (height)
  );

  rtm_stream_sva #(
      .DATA_W    (G_W),
      .DIM_W     (DIM_W),
      .CHECK_DIMS(1)
  ) u_grad_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (m_grad_valid),
      .ready    (m_grad_ready),
      .data     (m_grad_data),
      .eol      (m_grad_eol),
      .eof      (m_grad_eof),
      .row_items(width),
      .rows     (height)
  );

  // Take input only while the frame is open
  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !in_open_reg |-> !s_luma_ready);

  // Every filtered pixel reaches the line buffers while they scan rows
  a_rows_scanned :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      advance && t6_valid |-> v_state_reg == STATE_RUN);

endmodule

bind rtm_grad rtm_grad_sva #(
    .PCFG_W (PCFG_W),
    .TUPLE_W(TUPLE_W),
    .G_W    (G_W)
) u_grad_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .pcfg        (pcfg),
    .in_open_reg (in_open_reg),
    .v_state_reg (v_state_reg),
    .t6_valid    (t_valid_reg[5]),
    .advance     (advance),
    .s_luma_valid(s_luma_valid),
    .s_luma_ready(s_luma_ready),
    .s_luma_data (s_luma_data),
    .s_luma_eol  (s_luma_eol),
    .s_luma_eof  (s_luma_eof),
    .m_grad_valid(m_grad_valid),
    .m_grad_ready(m_grad_ready),
    .m_grad_data (m_grad_data),
    .m_grad_eol  (m_grad_eol),
    .m_grad_eof  (m_grad_eof)
);
