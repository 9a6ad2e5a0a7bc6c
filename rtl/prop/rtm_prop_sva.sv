// Propagation checker

`include "rtm_widths.vh"

module rtm_prop_sva #(
    parameter integer PCFG_W = `RTM_PCFG_W,
    parameter integer REC_W  = 96,
    parameter integer UP_W   = 32,
    parameter integer PREC_W = 128
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              pass_start,
    // Only the pass kind, size and stripe width are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [PCFG_W-1:0] pcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [       1:0] mode_reg,
    input wire              s_rec_valid,
    input wire              s_rec_ready,
    input wire [ REC_W-1:0] s_rec_data,
    input wire              s_rec_eol,
    input wire              s_rec_eof,
    input wire              s_up_valid,
    input wire              s_up_ready,
    input wire [  UP_W-1:0] s_up_data,
    input wire              s_up_eol,
    input wire              s_up_eof,
    input wire              m_rec_valid,
    input wire              m_rec_ready,
    input wire [PREC_W-1:0] m_rec_data,
    input wire              m_rec_eol,
    input wire              m_rec_eof
);

  // Shared definitions hold many constants this checker does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_FWD = 2'd1;
  localparam [1:0] MODE_JOIN = 2'd2;
  localparam integer DIM_W = RTM_DIM_W;

  wire [2:0] kind = pcfg[RTM_PCFG_KIND_LSB+:3];
  wire striped = pcfg[RTM_PCFG_STRIPED_BIT];
  wire [DIM_W-1:0] width = pcfg[RTM_PCFG_WIDTH_LSB+:DIM_W];
  wire [DIM_W-1:0] height = pcfg[RTM_PCFG_HEIGHT_LSB+:DIM_W];

  // Count the core columns of a striped pass, the whole width otherwise, and
  // chain 0's core columns of a split SOLVE pass
  wire [DIM_W-1:0] core_lo = striped ? pcfg[RTM_PCFG_CORE_LO_LSB+:DIM_W] : {DIM_W{1'b0}};
  wire [DIM_W-1:0] core_hi = striped ? pcfg[RTM_PCFG_CORE_HI_LSB+:DIM_W] : width - 1'b1;
  wire [DIM_W-1:0] cut = pcfg[RTM_PCFG_CUT_LSB+:DIM_W];
  wire lane_split = pcfg[RTM_PCFG_SPLIT_BIT] && (kind == RTM_PASS_SOLVE);
  wire [DIM_W-1:0] lane_hi = (core_hi < cut) ? core_hi : cut - 1'b1;
  wire [DIM_W-1:0] row_items = lane_split ? lane_hi - core_lo + 1'b1 :
                               striped ? pcfg[RTM_PCFG_SW_LSB+:DIM_W] : width;

  // Check the protocol on every port
  rtm_stream_sva #(
      .DATA_W    (REC_W),
      .DIM_W     (DIM_W),
      .CHECK_DIMS(1)
  ) u_rec_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_rec_valid),
      .ready    (s_rec_ready),
      .data     (s_rec_data),
      .eol      (s_rec_eol),
      .eof      (s_rec_eof),
      .row_items(row_items),
      .rows     (height)
  );

  rtm_stream_sva #(
      .DATA_W    (UP_W),
      .DIM_W     (DIM_W),
      .CHECK_DIMS(1)
  ) u_up_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_up_valid),
      .ready    (s_up_ready),
      .data     (s_up_data),
      .eol      (s_up_eol),
      .eof      (s_up_eof),
      .row_items(width),
      .rows     (height)
  );

  rtm_stream_sva #(
      .DATA_W    (PREC_W),
      .DIM_W     (DIM_W),
      .CHECK_DIMS(1)
  ) u_rec_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (m_rec_valid),
      .ready    (m_rec_ready),
      .data     (m_rec_data),
      .eol      (m_rec_eol),
      .eof      (m_rec_eof),
      .row_items(row_items),
      .rows     (height)
  );

  // Join both inputs in step, with matching row ends
  a_join_together :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      mode_reg == MODE_JOIN |-> ((s_rec_valid && s_rec_ready) == (s_up_valid && s_up_ready)));
  a_join_eol :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      mode_reg == MODE_JOIN && s_rec_valid && s_rec_ready |-> s_up_eol == s_rec_eol
          && s_up_eof == s_rec_eof);

  // Forward records in the solve kinds and GRAD, and stripe SOLVE alone
  a_forward_kinds :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && (kind == RTM_PASS_GRAD || kind == RTM_PASS_SOLVE0 || kind == RTM_PASS_SOLVE)
      |=> mode_reg == MODE_FWD);
  a_stripe_solve :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && striped |-> kind == RTM_PASS_SOLVE);

  // Take nothing while idle
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      mode_reg == MODE_IDLE |-> !s_rec_ready && !s_up_ready);

endmodule

bind rtm_prop rtm_prop_sva #(
    .PCFG_W(PCFG_W),
    .REC_W (REC_W),
    .UP_W  (UP_W),
    .PREC_W(PREC_W)
) u_prop_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .pass_start (pass_start),
    .pcfg       (pcfg),
    .mode_reg   (mode_reg),
    .s_rec_valid(s_rec_valid),
    .s_rec_ready(s_rec_ready),
    .s_rec_data (s_rec_data),
    .s_rec_eol  (s_rec_eol),
    .s_rec_eof  (s_rec_eof),
    .s_up_valid (s_up_valid),
    .s_up_ready (s_up_ready),
    .s_up_data  (s_up_data),
    .s_up_eol   (s_up_eol),
    .s_up_eof   (s_up_eof),
    .m_rec_valid(m_rec_valid),
    .m_rec_ready(m_rec_ready),
    .m_rec_data (m_rec_data),
    .m_rec_eol  (m_rec_eol),
    .m_rec_eof  (m_rec_eof)
);
