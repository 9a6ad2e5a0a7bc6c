// Output stage: level forwarding, median, confidence and packing

`include "rtm_widths.vh"

module rtm_post #(
    parameter integer LINE_W  = 960,
    parameter integer POST_EN = 1,
    parameter integer PCFG_W  = `RTM_PCFG_W,
    parameter integer PREC_W  = 128,
    parameter integer BEAT_W  = 256,
    parameter integer LEVELS  = 4,
    parameter integer WRITES  = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     pass_start,
    input  wire [       PCFG_W-1:0] pcfg,
    input  wire                     s_rec_valid,
    output wire                     s_rec_ready,
    input  wire [       PREC_W-1:0] s_rec_data,
    input  wire                     s_rec_eol,
    input  wire                     s_rec_eof,
    input  wire [       LEVELS-1:0] s_lvl_valid,
    output wire [       LEVELS-1:0] s_lvl_ready,
    input  wire [LEVELS*BEAT_W-1:0] s_lvl_data,
    input  wire [       LEVELS-1:0] s_lvl_eol,
    input  wire [       LEVELS-1:0] s_lvl_eof,
    output wire [       WRITES-1:0] m_wr_valid,
    input  wire [       WRITES-1:0] m_wr_ready,
    output wire [WRITES*BEAT_W-1:0] m_wr_data,
    output wire [       WRITES-1:0] m_wr_eol,
    output wire [       WRITES-1:0] m_wr_eof
);

  // Shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FLOW_W = RTM_PIX_FLOW_W;
  localparam integer GRAD_W = RTM_PIX_GRAD_W;
  localparam integer CONF_W = RTM_PIX_CONF_W;
  localparam integer DIM_W = RTM_DIM_W;

  // Pass settings
  reg pyr_reg;
  reg g_out_reg;
  reg du_out_reg;
  reg f1_out_reg;
  reg f2_out_reg;
  reg conf_out_reg;
  reg zero_reg;
  reg [DIM_W-1:0] width_reg;
  reg [DIM_W-1:0] height_reg;
  reg [15:0] gain_reg;
  reg median_start_reg;

  wire [FLOW_W-1:0] rec_f = s_rec_data[RTM_PREC_F_LSB+:FLOW_W];
  wire [FLOW_W-1:0] rec_du = s_rec_data[RTM_PREC_DU_LSB+:FLOW_W];
  wire [GRAD_W-1:0] rec_g = s_rec_data[RTM_PREC_G_LSB+:GRAD_W];

  wire [2:0] kind = pcfg[RTM_PCFG_KIND_LSB+:3];
  wire kind_flow = (kind == RTM_PASS_FINAL) | (kind == RTM_PASS_PROP) | (kind == RTM_PASS_ZERO);
  wire level_one = pcfg[RTM_PCFG_OUTPUT_BIT];

  // Sink readiness
  wire g_ready;
  wire w1_ready;
  wire f2_ready;
  wire conf_ready;
  wire rec_mode = g_out_reg | du_out_reg | f1_out_reg | f2_out_reg;
  wire                sinks_ready = (~g_out_reg | g_ready) & (~(du_out_reg | f1_out_reg) | w1_ready) &
                                    (~f2_out_reg | f2_ready) & (~conf_out_reg | conf_ready);
  wire take = s_rec_valid & s_rec_ready;

  // Pixel streams ahead of the packers
  wire g_pix_valid;
  wire g_pix_ready;
  wire [GRAD_W+1:0] g_pix_data;
  wire w1_pix_valid;
  wire w1_pix_ready;
  wire [FLOW_W+1:0] w1_pix_data;
  wire w2_pix_valid;
  wire w2_pix_ready;
  wire [FLOW_W-1:0] w2_pix_data;
  wire w2_pix_eol;
  wire w2_pix_eof;

  // Occupancy is not needed, the ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] g_fifo_count;
  wire [1:0] w1_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Packed beats
  wire [WRITES-1:0] pack_valid;
  wire [WRITES-1:0] pack_ready;
  wire [WRITES*BEAT_W-1:0] pack_data;
  wire [WRITES-1:0] pack_eol;
  wire [WRITES-1:0] pack_eof;

  assign s_rec_ready = rec_mode & sinks_ready;

  // Latch the routing of the pass
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pyr_reg          <= 1'b0;
      g_out_reg        <= 1'b0;
      du_out_reg       <= 1'b0;
      f1_out_reg       <= 1'b0;
      f2_out_reg       <= 1'b0;
      conf_out_reg     <= 1'b0;
      zero_reg         <= 1'b0;
      width_reg        <= {DIM_W{1'b0}};
      height_reg       <= {DIM_W{1'b0}};
      gain_reg         <= 16'd0;
      median_start_reg <= 1'b0;
    end else begin
      median_start_reg <= 1'b0;
      if (pass_start) begin
        pyr_reg          <= (kind == RTM_PASS_PYR);
        g_out_reg        <= (kind == RTM_PASS_SOLVE0) | (kind == RTM_PASS_GRAD);
        du_out_reg       <= (kind == RTM_PASS_SOLVE0) | (kind == RTM_PASS_SOLVE);
        f1_out_reg       <= kind_flow & ~level_one;
        f2_out_reg       <= kind_flow & level_one;
        conf_out_reg     <= kind_flow & level_one & (POST_EN != 0);
        zero_reg         <= (kind == RTM_PASS_ZERO);
        width_reg        <= pcfg[RTM_PCFG_WIDTH_LSB+:DIM_W];
        height_reg       <= pcfg[RTM_PCFG_HEIGHT_LSB+:DIM_W];
        gain_reg         <= pcfg[RTM_PCFG_GAIN_LSB+:16];
        median_start_reg <= kind_flow & level_one;
      end
    end
  end

  // Gradient records to WR0
  rtm_fifo #(
      .DATA_W(GRAD_W + 2),
      .DEPTH (2)
  ) u_g_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(take & g_out_reg),
      .s_ready(g_ready),
      .s_data ({s_rec_eof, s_rec_eol, rec_g}),
      .m_valid(g_pix_valid),
      .m_ready(g_pix_ready),
      .m_data (g_pix_data),
      .count  (g_fifo_count)
  );

  // Residual or level flow to WR1
  rtm_fifo #(
      .DATA_W(FLOW_W + 2),
      .DEPTH (2)
  ) u_w1_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(take & (du_out_reg | f1_out_reg)),
      .s_ready(w1_ready),
      .s_data ({s_rec_eof, s_rec_eol, du_out_reg ? rec_du : rec_f}),
      .m_valid(w1_pix_valid),
      .m_ready(w1_pix_ready),
      .m_data (w1_pix_data),
      .count  (w1_fifo_count)
  );

  generate
    if (POST_EN != 0) begin : g_post

      wire              w3_pix_valid;
      wire              w3_pix_ready;
      wire [CONF_W-1:0] w3_pix_data;
      wire              w3_pix_eol;
      wire              w3_pix_eof;

      // Median of F to WR2
      rtm_post_median #(
          .LINE_W(LINE_W),
          .DIM_W (DIM_W)
      ) u_median (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (clear),
          .start  (median_start_reg),
          .width  (width_reg),
          .height (height_reg),
          .s_valid(take & f2_out_reg),
          .s_ready(f2_ready),
          .s_data (rec_f),
          .m_valid(w2_pix_valid),
          .m_ready(w2_pix_ready),
          .m_data (w2_pix_data),
          .m_eol  (w2_pix_eol),
          .m_eof  (w2_pix_eof)
      );

      // Confidence to WR3
      rtm_post_conf u_conf (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (clear),
          .gain   (gain_reg),
          .zero   (zero_reg),
          .s_valid(take & conf_out_reg),
          .s_ready(conf_ready),
          .s_du   (rec_du),
          .s_g    (rec_g),
          .s_eol  (s_rec_eol),
          .s_eof  (s_rec_eof),
          .m_valid(w3_pix_valid),
          .m_ready(w3_pix_ready),
          .m_data (w3_pix_data),
          .m_eol  (w3_pix_eol),
          .m_eof  (w3_pix_eof)
      );

      // Pack the confidence bytes
      rtm_pack #(
          .PIX_W (CONF_W),
          .BEAT_W(BEAT_W)
      ) u_pack3 (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (clear),
          .s_pix_valid (w3_pix_valid),
          .s_pix_ready (w3_pix_ready),
          .s_pix_data  (w3_pix_data),
          .s_pix_eol   (w3_pix_eol),
          .s_pix_eof   (w3_pix_eof),
          .m_beat_valid(pack_valid[3]),
          .m_beat_ready(pack_ready[3]),
          .m_beat_data (pack_data[3*BEAT_W+:BEAT_W]),
          .m_beat_eol  (pack_eol[3]),
          .m_beat_eof  (pack_eof[3])
      );

    end else begin : g_bypass

      wire [FLOW_W+1:0] f2_fifo_data;
      // Occupancy is not needed, the ready covers it
      /* verilator lint_off UNUSEDSIGNAL */
      wire [       1:0] f2_fifo_count;
      /* verilator lint_on UNUSEDSIGNAL */

      // Unfiltered F to WR2, no confidence plane
      rtm_fifo #(
          .DATA_W(FLOW_W + 2),
          .DEPTH (2)
      ) u_f2_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (clear),
          .s_valid(take & f2_out_reg),
          .s_ready(f2_ready),
          .s_data ({s_rec_eof, s_rec_eol, rec_f}),
          .m_valid(w2_pix_valid),
          .m_ready(w2_pix_ready),
          .m_data (f2_fifo_data),
          .count  (f2_fifo_count)
      );

      assign w2_pix_data                 = f2_fifo_data[FLOW_W-1:0];
      assign w2_pix_eol                  = f2_fifo_data[FLOW_W];
      assign w2_pix_eof                  = f2_fifo_data[FLOW_W+1];
      assign conf_ready                  = 1'b1;
      assign pack_valid[3]               = 1'b0;
      assign pack_data[3*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
      assign pack_eol[3]                 = 1'b0;
      assign pack_eof[3]                 = 1'b0;

      // Median and confidence settings have no user in this build
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_settings = &{1'b0, zero_reg, width_reg, height_reg, gain_reg, median_start_reg,
                               pack_ready[3]};
      /* verilator lint_on UNUSEDSIGNAL */

    end
  endgenerate

  // Pack each write stream into beats
  rtm_pack #(
      .PIX_W (GRAD_W),
      .BEAT_W(BEAT_W)
  ) u_pack0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .s_pix_valid (g_pix_valid),
      .s_pix_ready (g_pix_ready),
      .s_pix_data  (g_pix_data[GRAD_W-1:0]),
      .s_pix_eol   (g_pix_data[GRAD_W]),
      .s_pix_eof   (g_pix_data[GRAD_W+1]),
      .m_beat_valid(pack_valid[0]),
      .m_beat_ready(pack_ready[0]),
      .m_beat_data (pack_data[0*BEAT_W+:BEAT_W]),
      .m_beat_eol  (pack_eol[0]),
      .m_beat_eof  (pack_eof[0])
  );

  rtm_pack #(
      .PIX_W (FLOW_W),
      .BEAT_W(BEAT_W)
  ) u_pack1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .s_pix_valid (w1_pix_valid),
      .s_pix_ready (w1_pix_ready),
      .s_pix_data  (w1_pix_data[FLOW_W-1:0]),
      .s_pix_eol   (w1_pix_data[FLOW_W]),
      .s_pix_eof   (w1_pix_data[FLOW_W+1]),
      .m_beat_valid(pack_valid[1]),
      .m_beat_ready(pack_ready[1]),
      .m_beat_data (pack_data[1*BEAT_W+:BEAT_W]),
      .m_beat_eol  (pack_eol[1]),
      .m_beat_eof  (pack_eof[1])
  );

  rtm_pack #(
      .PIX_W (FLOW_W),
      .BEAT_W(BEAT_W)
  ) u_pack2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .s_pix_valid (w2_pix_valid),
      .s_pix_ready (w2_pix_ready),
      .s_pix_data  (w2_pix_data),
      .s_pix_eol   (w2_pix_eol),
      .s_pix_eof   (w2_pix_eof),
      .m_beat_valid(pack_valid[2]),
      .m_beat_ready(pack_ready[2]),
      .m_beat_data (pack_data[2*BEAT_W+:BEAT_W]),
      .m_beat_eol  (pack_eol[2]),
      .m_beat_eof  (pack_eof[2])
  );


  // Pyramid levels bypass the packers
  assign m_wr_valid  = pyr_reg ? s_lvl_valid : pack_valid;
  assign m_wr_data   = pyr_reg ? s_lvl_data : pack_data;
  assign m_wr_eol    = pyr_reg ? s_lvl_eol : pack_eol;
  assign m_wr_eof    = pyr_reg ? s_lvl_eof : pack_eof;
  assign s_lvl_ready = pyr_reg ? m_wr_ready : {LEVELS{1'b0}};
  assign pack_ready  = pyr_reg ? {WRITES{1'b0}} : m_wr_ready;

endmodule
