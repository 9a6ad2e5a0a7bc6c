// DMA read channel

module rtm_dma_rd_chan #(
    parameter integer FIFO_DEPTH = 64,
    parameter integer CREDIT_W   = $clog2(FIFO_DEPTH + 1),
    parameter integer SPAD_EN    = 1,
    parameter integer OUT_REG    = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         halt,
    // command
    input  wire         start,
    input  wire         target,
    input  wire [ 31:0] base,
    input  wire [ 15:0] row_bytes,
    input  wire [ 11:0] rows,
    input  wire [ 31:0] stride,
    // burst issue
    output wire         issue_req,
    output wire [ 31:0] issue_addr,
    output wire [  3:0] issue_len,
    input  wire         issue_take,
    // burst return
    input  wire         ret_take,
    output wire         ret_valid,
    output wire [ 31:0] ret_addr,
    // data from R
    input  wire         push,
    input  wire [255:0] push_data,
    output wire         push_ready,
    // scratchpad beats
    output wire         spad_valid,
    input  wire         spad_ready,
    output wire [ 13:0] spad_addr,
    input  wire         spad_resp,
    input  wire [255:0] spad_data,
    output wire         spad_push,
    output wire         spad_pending,
    output wire         spad_mode,
    // stream
    output wire         m_valid,
    input  wire         m_ready,
    output wire [255:0] m_data,
    output wire         m_eol,
    output wire         m_eof,
    output wire         pop,
    // status
    output wire         busy,
    output wire [ 11:0] row_beats,
    output wire [ 11:0] frame_rows
);

  // The shared header has more constants than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEATS_W = RTM_ROWB_W - 4;
  localparam integer FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam integer BURST_W = 5;
  localparam integer SPAD_ADDR_W = RTM_SPAD_ADDR_W;
  localparam integer SPAD_OUT_W = 3;
  localparam integer BEAT_SHIFT = 5;

  reg                       busy_reg;
  reg  [       BEATS_W-1:0] row_beats_reg;
  reg  [     RTM_DIM_W-1:0] rows_reg;
  reg  [RTM_AXI_STRB_W-1:0] tail_strb_reg;
  reg  [      CREDIT_W-1:0] credit_reg;
  reg  [       BEATS_W-1:0] col_left_reg;
  reg  [     RTM_DIM_W-1:0] rows_left_reg;
  reg                       spad_reg;
  reg  [               3:0] spad_beat_reg;
  reg  [    SPAD_OUT_W-1:0] spad_out_reg;
  reg                       spad_ret_reg;
  reg  [RTM_AXI_DATA_W-1:0] spad_data_reg;

  wire [       BEATS_W-1:0] cmd_beats;
  wire [RTM_AXI_STRB_W-1:0] cmd_tail_strb;
  wire [RTM_AXI_DATA_W-1:0] tail_mask;
  wire                      issue_valid;
  wire [       BURST_W-1:0] issue_beats = {1'b0, issue_len} + 1'b1;
  wire                      fifo_valid;
  wire [RTM_AXI_DATA_W-1:0] fifo_data;
  wire                      fifo_ready;
  wire                      row_end;
  wire                      frame_end;
  wire [RTM_AXI_DATA_W-1:0] beat;

  // Walker and FIFO outputs this channel does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      issue_row_end;
  wire                      issue_last;
  wire                      ret_row_end;
  wire                      ret_last;
  wire [               3:0] ret_len;
  wire [    FIFO_CNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      delivered = m_valid & m_ready;
  wire                      spad_fire = spad_valid & spad_ready;
  wire                      spad_burst_end = spad_fire && (spad_beat_reg == issue_len);
  wire                      spad_ret = spad_resp && (spad_out_reg != {SPAD_OUT_W{1'b0}});
  wire                      fifo_push = push | spad_push;
  wire [RTM_AXI_DATA_W-1:0] fifo_push_data = spad_reg ? spad_data_reg : push_data;

  assign pop = fifo_valid & fifo_ready;

  // Beats a row and strobe of the last beat
  assign cmd_tail_strb = (row_bytes[4:0] == 5'd0) ? {RTM_AXI_STRB_W{1'b1}} :
      ~({RTM_AXI_STRB_W{1'b1}} << row_bytes[4:0]);
  assign cmd_beats = {1'b0, row_bytes[RTM_ROWB_W-1:5]} + {{(BEATS_W - 1) {1'b0}}, (row_bytes[4:0] != 5'd0)};

  genvar i;
  generate
    for (i = 0; i < RTM_AXI_STRB_W; i = i + 1) begin : g_tail
      assign tail_mask[i*8+:8] = {8{tail_strb_reg[i] | ~row_end}};
    end
  endgenerate

  // Issue side walker
  rtm_dma_walker #(
      .ADDR_W (RTM_AXI_ADDR_W),
      .BEATS_W(BEATS_W),
      .DIM_W  (RTM_DIM_W)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (start),
      .base         (base),
      .row_beats    (cmd_beats),
      .rows         (rows),
      .stride       (stride),
      .take         (issue_take | spad_burst_end),
      .burst_valid  (issue_valid),
      .burst_addr   (issue_addr),
      .burst_len    (issue_len),
      .burst_row_end(issue_row_end),
      .burst_last   (issue_last)
  );

  // Return side walker, tracks the burst now arriving on R
  rtm_dma_walker #(
      .ADDR_W (RTM_AXI_ADDR_W),
      .BEATS_W(BEATS_W),
      .DIM_W  (RTM_DIM_W)
  ) u_return (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (start),
      .base         (base),
      .row_beats    (cmd_beats),
      .rows         (rows),
      .stride       (stride),
      .take         (ret_take),
      .burst_valid  (ret_valid),
      .burst_addr   (ret_addr),
      .burst_len    (ret_len),
      .burst_row_end(ret_row_end),
      .burst_last   (ret_last)
  );

  // Reserve FIFO room for the whole burst at issue, or for one scratchpad beat
  assign issue_req = issue_valid && !spad_reg &&
      ({{(CREDIT_W - BURST_W) {1'b0}}, issue_beats} <= credit_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      credit_reg <= FIFO_DEPTH[CREDIT_W-1:0];
    end else begin
      credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, pop} -
          (issue_take ? {{(CREDIT_W - BURST_W) {1'b0}}, issue_beats} : {CREDIT_W{1'b0}}) -
          {{(CREDIT_W - 1) {1'b0}}, spad_fire};
    end
  end

  // Select the target for the whole command
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      spad_reg <= 1'b0;
    end else if (start) begin
      spad_reg <= target & (SPAD_EN != 0);
    end
  end

  // Split each walker burst into scratchpad beats
  assign spad_valid = rst_n && spad_reg && issue_valid && !halt && (credit_reg != {CREDIT_W{1'b0}});
  assign spad_addr = issue_addr[BEAT_SHIFT+:SPAD_ADDR_W] + {{(SPAD_ADDR_W - 4) {1'b0}}, spad_beat_reg};

  always @(posedge clk) begin
    if (!rst_n || clear || start) begin
      spad_beat_reg <= 4'd0;
    end else if (spad_fire) begin
      spad_beat_reg <= spad_burst_end ? 4'd0 : spad_beat_reg + 1'b1;
    end
  end

  // Count scratchpad reads in flight. A response with none in flight is ignored.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      spad_out_reg <= {SPAD_OUT_W{1'b0}};
      spad_ret_reg <= 1'b0;
    end else begin
      spad_out_reg <= spad_out_reg + {{(SPAD_OUT_W - 1) {1'b0}}, spad_fire} -
          {{(SPAD_OUT_W - 1) {1'b0}}, spad_ret};
      spad_ret_reg <= spad_ret;
    end
  end

  // Register returned beats, dropped once the DMA halts
  always @(posedge clk) begin
    if (spad_ret) begin
      spad_data_reg <= spad_data;
    end
  end

  assign spad_push    = spad_ret_reg & ~halt;
  assign spad_pending = (spad_out_reg != {SPAD_OUT_W{1'b0}}) | spad_ret_reg;
  assign spad_mode    = spad_reg;

  // Beat FIFO
  rtm_fifo #(
      .DATA_W(RTM_AXI_DATA_W),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(fifo_push),
      .s_ready(push_ready),
      .s_data (fifo_push_data),
      .m_valid(fifo_valid),
      .m_ready(fifo_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  // Count rows on the stream side
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= 1'b1;
    end else if (delivered && m_eof) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      row_beats_reg <= cmd_beats;
      rows_reg      <= rows;
      tail_strb_reg <= cmd_tail_strb;
      col_left_reg  <= cmd_beats;
      rows_left_reg <= rows;
    end else if (pop) begin
      if (row_end) begin
        col_left_reg  <= row_beats_reg;
        rows_left_reg <= rows_left_reg - 1'b1;
      end else begin
        col_left_reg <= col_left_reg - 1'b1;
      end
    end
  end

  assign row_end   = (col_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});
  assign frame_end = row_end && (rows_left_reg == {{(RTM_DIM_W - 1) {1'b0}}, 1'b1});
  assign beat      = fifo_data & tail_mask;

  // Register the stream on request. The consumer's ready then reaches only the occupancy and
  // read pointer of the slice, and never its entries, the FIFO or the credit count.
  generate
    if (OUT_REG != 0) begin : g_out_reg
      rtm_dma_slice #(
          .DATA_W(RTM_AXI_DATA_W + 2)
      ) u_out (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (clear),
          .s_valid(fifo_valid),
          .s_ready(fifo_ready),
          .s_data ({beat, row_end, frame_end}),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data ({m_data, m_eol, m_eof})
      );
    end else begin : g_out_wire
      assign fifo_ready = m_ready;
      assign m_valid    = fifo_valid;
      assign m_data     = beat;
      assign m_eol      = row_end;
      assign m_eof      = frame_end;
    end
  endgenerate

  assign busy       = busy_reg;
  assign row_beats  = row_beats_reg;
  assign frame_rows = rows_reg;

endmodule
