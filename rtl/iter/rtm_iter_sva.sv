// Stream, FIFO and mode checker of the solver chain

`include "rtm_widths.vh"

module rtm_iter_sva #(
    parameter integer STAGES  = 32,
    parameter integer CHAIN_W = 960
) (
    input wire         clk,
    input wire         rst_n,
    input wire         clear,
    input wire         pass_start,
    // verilator lint_off UNUSEDSIGNAL
    // Only kind, size and the stripe fields are checked here
    input wire [`RTM_PCFG_W-1:0] pcfg,
    // verilator lint_on UNUSEDSIGNAL

    input wire        s_du_valid,
    input wire        s_du_ready,
    input wire [31:0] s_du_data,
    input wire        s_du_eol,
    input wire        s_du_eof,
    input wire        s_grad_valid,
    input wire        s_grad_ready,
    input wire [63:0] s_grad_data,
    input wire        s_grad_eol,
    input wire        s_grad_eof,
    input wire        m_rec_valid,
    input wire        m_rec_ready,
    input wire [95:0] m_rec_data,
    input wire        m_rec_eol,
    input wire        m_rec_eof,
    input wire        acc_valid,

    input wire [     1:0] mode_reg,
    input wire            read_du_reg,
    input wire            read_g_reg,
    input wire            in_push,
    input wire            in_s_ready,
    input wire            in_pop,
    input wire            in_m_valid,
    input wire            out_s_valid,
    input wire            out_s_ready,
    input wire            chain_push,
    input wire            core_push,
    input wire            advance_reg,
    input wire [STAGES:0] chain_valid,
    input wire            tail_eol,
    input wire            tail_eof,
    input wire            tail_core,
    input wire            tail_core_last,
    input wire [    31:0] out_s_du
);

  // verilator lint_off UNUSEDPARAM
  // Shared definitions, most of which other units use
  `include "rtm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_BYPASS = 2'd3;

  wire [RTM_DIM_W-1:0] cfg_width = pcfg[RTM_PCFG_WIDTH_LSB+:RTM_DIM_W];
  wire [RTM_DIM_W-1:0] cfg_height = pcfg[RTM_PCFG_HEIGHT_LSB+:RTM_DIM_W];
  wire [31:0] width_int = {{(32 - RTM_DIM_W) {1'b0}}, cfg_width};
  wire [31:0] height_int = {{(32 - RTM_DIM_W) {1'b0}}, cfg_height};
  wire [2:0] cfg_kind = pcfg[RTM_PCFG_KIND_LSB+:3];
  wire cfg_iterate = (cfg_kind == RTM_PASS_SOLVE0) || (cfg_kind == RTM_PASS_SOLVE) ||
      (cfg_kind == RTM_PASS_FINAL);
  wire cfg_bypass = (cfg_kind == RTM_PASS_PROP) || (cfg_kind == RTM_PASS_GRAD);
  wire cfg_striped = pcfg[RTM_PCFG_STRIPED_BIT];
  wire [RTM_DIM_W-1:0] cfg_sw = pcfg[RTM_PCFG_SW_LSB+:RTM_DIM_W];
  wire [RTM_DIM_W-1:0] cfg_core_lo = pcfg[RTM_PCFG_CORE_LO_LSB+:RTM_DIM_W];
  wire [RTM_DIM_W-1:0] cfg_core_hi = pcfg[RTM_PCFG_CORE_HI_LSB+:RTM_DIM_W];
  wire [RTM_DIM_W-1:0] rec_items = (cfg_striped && cfg_iterate) ? cfg_sw : cfg_width;

  // Check protocol and frame shape on every port
  rtm_stream_sva #(
      .DATA_W    (32),
      .DIM_W     (RTM_DIM_W),
      .CHECK_DIMS(1)
  ) u_du_sva (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_du_valid),
      .ready    (s_du_ready),
      .data     (s_du_data),
      .eol      (s_du_eol),
      .eof      (s_du_eof),
      .row_items(cfg_width),
      .rows     (cfg_height)
  );

  rtm_stream_sva #(
      .DATA_W    (64),
      .DIM_W     (RTM_DIM_W),
      .CHECK_DIMS(1)
  ) u_grad_sva (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_grad_valid),
      .ready    (s_grad_ready),
      .data     (s_grad_data),
      .eol      (s_grad_eol),
      .eof      (s_grad_eof),
      .row_items(cfg_width),
      .rows     (cfg_height)
  );

  rtm_stream_sva #(
      .DATA_W    (96),
      .DIM_W     (RTM_DIM_W),
      .CHECK_DIMS(1)
  ) u_rec_sva (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (m_rec_valid),
      .ready    (m_rec_ready),
      .data     (m_rec_data),
      .eol      (m_rec_eol),
      .eof      (m_rec_eof),
      .row_items(rec_items),
      .rows     (cfg_height)
  );

  // Check an iterating pass fits the chain. Bypass passes can be wider.
  a_pass_size :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && (cfg_iterate || cfg_bypass) |-> (width_int >= RTM_MIN_LEVEL_DIM) &&
      (height_int >= RTM_MIN_LEVEL_DIM) && (!cfg_iterate || (width_int <= CHAIN_W)));

  // Check the stripe fields of a striped SOLVE pass
  a_stripe_kind :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && cfg_striped |-> cfg_kind == RTM_PASS_SOLVE);
  a_stripe_core :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pass_start && cfg_striped |-> (cfg_core_lo <= cfg_core_hi) && (cfg_core_hi < cfg_width) &&
      (cfg_sw == cfg_core_hi - cfg_core_lo + 1'b1));

  // Check FIFO fill
  a_in_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in_push |-> in_s_ready);
  a_in_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in_pop |-> in_m_valid);
  a_out_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) chain_push |-> out_s_ready);
  a_out_bypass_only :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_s_valid && (mode_reg != MODE_BYPASS) |-> chain_push);

  // Count core records a chain row and match them with sw
  reg [RTM_DIM_W-1:0] core_count_reg;
  reg [RTM_DIM_W-1:0] sw_reg;
  reg striped_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      core_count_reg <= {RTM_DIM_W{1'b0}};
      sw_reg <= {RTM_DIM_W{1'b0}};
      striped_reg <= 1'b0;
    end else if (pass_start) begin
      core_count_reg <= {RTM_DIM_W{1'b0}};
      sw_reg <= cfg_sw;
      striped_reg <= cfg_striped && cfg_iterate;
    end else if (chain_push) begin
      core_count_reg <= tail_eol ? {RTM_DIM_W{1'b0}} : core_count_reg + {{(RTM_DIM_W - 1) {1'b0}},
                                                                         tail_core};
    end
  end

  a_core_row_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      chain_push && tail_eol && striped_reg |-> core_count_reg + {{(RTM_DIM_W - 1) {1'b0}},
                                                                  tail_core} == sw_reg);
  a_unstriped_keeps_all :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      chain_push && !striped_reg |-> tail_core && (tail_core_last == tail_eol));
  a_core_only :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_s_valid && (mode_reg != MODE_BYPASS) |-> core_push);
  a_last_core_before_eof :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      chain_push && tail_eof |-> !tail_core || tail_core_last);

  // Keep the chain still in bypass
  a_bypass_no_chain :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      mode_reg == MODE_BYPASS |-> !advance_reg && (chain_valid == {(STAGES + 1) {1'b0}}));
  a_bypass_du_zero :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_s_valid && (mode_reg == MODE_BYPASS) && !read_du_reg |-> out_s_du == 32'd0);

  // Keep unused inputs unread
  a_idle_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      mode_reg == MODE_IDLE |-> !s_du_ready && !s_grad_ready);
  a_du_not_read :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !read_du_reg |-> !s_du_ready);
  a_grad_not_read :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !read_g_reg |-> !s_grad_ready);

  // Report no change sum in bypass
  a_bypass_no_acc :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      mode_reg == MODE_BYPASS |-> !acc_valid);

endmodule

bind rtm_iter rtm_iter_sva #(
    .STAGES (STAGES),
    .CHAIN_W(CHAIN_W)
) u_iter_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .pass_start    (pass_start),
    .pcfg          (pcfg),
    .s_du_valid    (s_du_valid),
    .s_du_ready    (s_du_ready),
    .s_du_data     (s_du_data),
    .s_du_eol      (s_du_eol),
    .s_du_eof      (s_du_eof),
    .s_grad_valid  (s_grad_valid),
    .s_grad_ready  (s_grad_ready),
    .s_grad_data   (s_grad_data),
    .s_grad_eol    (s_grad_eol),
    .s_grad_eof    (s_grad_eof),
    .m_rec_valid   (m_rec_valid),
    .m_rec_ready   (m_rec_ready),
    .m_rec_data    (m_rec_data),
    .m_rec_eol     (m_rec_eol),
    .m_rec_eof     (m_rec_eof),
    .acc_valid     (acc_valid),
    .mode_reg      (mode_reg),
    .read_du_reg   (read_du_reg),
    .read_g_reg    (read_g_reg),
    .in_push       (in_push),
    .in_s_ready    (in_s_ready),
    .in_pop        (in_pop),
    .in_m_valid    (in_m_valid),
    .out_s_valid   (out_s_valid),
    .out_s_ready   (out_s_ready),
    .chain_push    (chain_push),
    .core_push     (core_push),
    .advance_reg   (advance_reg),
    .chain_valid   (chain_valid),
    .tail_eol      (tail_eol),
    .tail_eof      (tail_eof),
    .tail_core     (tail_core),
    .tail_core_last(tail_core_last),
    .out_s_du      (out_s_data[31:0])
);
