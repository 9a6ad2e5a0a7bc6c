// DMA read channel

module rtm_dma_rd_chan #(
    parameter integer FIFO_DEPTH = 64,
    parameter integer CREDIT_W   = $clog2(FIFO_DEPTH + 1)
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    // command
    input  wire         start,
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
    // stream
    output wire         m_valid,
    input  wire         m_ready,
    output wire [255:0] m_data,
    output wire         m_eol,
    output wire         m_eof,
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

  reg                       busy_reg;
  reg  [       BEATS_W-1:0] row_beats_reg;
  reg  [     RTM_DIM_W-1:0] rows_reg;
  reg  [RTM_AXI_STRB_W-1:0] tail_strb_reg;
  reg  [      CREDIT_W-1:0] credit_reg;
  reg  [       BEATS_W-1:0] col_left_reg;
  reg  [     RTM_DIM_W-1:0] rows_left_reg;

  wire [       BEATS_W-1:0] cmd_beats;
  wire [RTM_AXI_STRB_W-1:0] cmd_tail_strb;
  wire [RTM_AXI_DATA_W-1:0] tail_mask;
  wire                      issue_valid;
  wire [       BURST_W-1:0] issue_beats = {1'b0, issue_len} + 1'b1;
  wire                      fifo_valid;
  wire [RTM_AXI_DATA_W-1:0] fifo_data;

  // Walker and FIFO outputs this channel does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      issue_row_end;
  wire                      issue_last;
  wire                      ret_row_end;
  wire                      ret_last;
  wire [               3:0] ret_len;
  wire [    FIFO_CNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      pop = fifo_valid & m_ready;

  // Beats a row and strobe of the last beat
  assign cmd_tail_strb = (row_bytes[4:0] == 5'd0) ? {RTM_AXI_STRB_W{1'b1}} :
      ~({RTM_AXI_STRB_W{1'b1}} << row_bytes[4:0]);
  assign cmd_beats = {1'b0, row_bytes[RTM_ROWB_W-1:5]} + {{(BEATS_W - 1) {1'b0}}, (row_bytes[4:0] != 5'd0)};

  genvar i;
  generate
    for (i = 0; i < RTM_AXI_STRB_W; i = i + 1) begin : g_tail
      assign tail_mask[i*8+:8] = {8{tail_strb_reg[i] | ~m_eol}};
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
      .take         (issue_take),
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

  // Reserve FIFO room for the whole burst at issue
  assign issue_req = issue_valid && ({{(CREDIT_W - BURST_W) {1'b0}}, issue_beats} <= credit_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      credit_reg <= FIFO_DEPTH[CREDIT_W-1:0];
    end else begin
      credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, pop} -
          (issue_take ? {{(CREDIT_W - BURST_W) {1'b0}}, issue_beats} : {CREDIT_W{1'b0}});
    end
  end

  // Beat FIFO
  rtm_fifo #(
      .DATA_W(RTM_AXI_DATA_W),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data (push_data),
      .m_valid(fifo_valid),
      .m_ready(m_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  // Count rows on the stream side
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= 1'b1;
    end else if (pop && m_eof) begin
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
      if (m_eol) begin
        col_left_reg  <= row_beats_reg;
        rows_left_reg <= rows_left_reg - 1'b1;
      end else begin
        col_left_reg <= col_left_reg - 1'b1;
      end
    end
  end

  assign m_valid    = fifo_valid;
  assign m_eol      = (col_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});
  assign m_eof      = m_eol && (rows_left_reg == {{(RTM_DIM_W - 1) {1'b0}}, 1'b1});
  assign m_data     = fifo_data & tail_mask;
  assign busy       = busy_reg;
  assign row_beats  = row_beats_reg;
  assign frame_rows = rows_reg;

endmodule
