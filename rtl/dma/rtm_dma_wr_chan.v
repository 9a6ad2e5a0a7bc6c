// DMA write channel

module rtm_dma_wr_chan #(
    parameter integer FIFO_DEPTH = 64,
    parameter integer SPAD_EN    = 1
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
    output wire         issue_row_end,
    input  wire         issue_take,
    // burst return
    input  wire         ret_take,
    output wire         ret_valid,
    output wire [ 31:0] ret_addr,
    // stream
    input  wire         s_valid,
    output wire         s_ready,
    input  wire [255:0] s_data,
    // data to W
    output wire         w_valid,
    output wire [255:0] w_data,
    input  wire         w_pop,
    output wire [ 31:0] tail_strb,
    output wire [  5:0] tail_bytes,
    // scratchpad beats
    output wire         spad_valid,
    input  wire         spad_ready,
    output wire [ 13:0] spad_addr,
    output wire         spad_mode,
    // status
    output wire         busy,
    output wire         push,
    output wire         push_ready,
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
  localparam integer BEAT_SHIFT = 5;

  reg                       busy_reg;
  reg  [       BEATS_W-1:0] row_beats_reg;
  reg  [     RTM_DIM_W-1:0] rows_reg;
  reg  [RTM_AXI_STRB_W-1:0] tail_strb_reg;
  reg  [               5:0] tail_bytes_reg;
  reg  [    FIFO_CNT_W-1:0] ready_beats_reg;
  reg                       spad_reg;
  reg  [               3:0] spad_beat_reg;

  wire [       BEATS_W-1:0] cmd_beats;
  wire [RTM_AXI_STRB_W-1:0] cmd_tail_strb;
  wire                      issue_valid;
  wire                      ret_last;
  wire [       BURST_W-1:0] issue_beats = {1'b0, issue_len} + 1'b1;
  wire                      spad_fire = spad_valid & spad_ready;
  wire                      spad_burst_end = spad_fire && (spad_beat_reg == issue_len);

  // Walker and FIFO outputs this channel does not need
  wire                      issue_last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      ret_row_end;
  wire [               3:0] ret_len;
  wire [    FIFO_CNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beats a row and strobe of the last beat
  assign cmd_tail_strb = (row_bytes[4:0] == 5'd0) ? {RTM_AXI_STRB_W{1'b1}} :
      ~({RTM_AXI_STRB_W{1'b1}} << row_bytes[4:0]);
  assign cmd_beats = {1'b0, row_bytes[RTM_ROWB_W-1:5]} +
      {{(BEATS_W - 1) {1'b0}}, (row_bytes[4:0] != 5'd0)};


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

  // Return side walker, tracks the burst whose response is due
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

  // Request AW only once the whole burst sits in the FIFO
  assign issue_req = issue_valid && !spad_reg &&
      ({{(FIFO_CNT_W - BURST_W) {1'b0}}, issue_beats} <= ready_beats_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      ready_beats_reg <= {FIFO_CNT_W{1'b0}};
    end else begin
      ready_beats_reg <= ready_beats_reg + {{(FIFO_CNT_W - 1) {1'b0}}, push} -
          (issue_take ? {{(FIFO_CNT_W - BURST_W) {1'b0}}, issue_beats} : {FIFO_CNT_W{1'b0}}) -
          {{(FIFO_CNT_W - 1) {1'b0}}, spad_fire};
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

  // Send each buffered beat to the scratchpad with its address
  assign spad_valid = rst_n && spad_reg && issue_valid && w_valid && !halt;
  assign spad_addr = issue_addr[BEAT_SHIFT+:SPAD_ADDR_W] + {{(SPAD_ADDR_W - 4) {1'b0}}, spad_beat_reg};
  assign spad_mode = spad_reg;

  always @(posedge clk) begin
    if (!rst_n || clear || start) begin
      spad_beat_reg <= 4'd0;
    end else if (spad_fire) begin
      spad_beat_reg <= spad_burst_end ? 4'd0 : spad_beat_reg + 1'b1;
    end
  end

  // Beat FIFO, input dropped once the DMA halts
  assign push    = s_valid & busy_reg & ~halt & push_ready;
  assign s_ready = halt | (busy_reg & push_ready);

  rtm_fifo #(
      .DATA_W(RTM_AXI_DATA_W),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data (s_data),
      .m_valid(w_valid),
      .m_ready(w_pop | spad_fire),
      .m_data (w_data),
      .count  (fifo_count)
  );

  // Busy until the last write response, or the last scratchpad beat
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= 1'b1;
    end else if ((ret_take && ret_last) || (spad_burst_end && issue_last)) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      row_beats_reg  <= cmd_beats;
      rows_reg       <= rows;
      tail_strb_reg  <= cmd_tail_strb;
      tail_bytes_reg <= (row_bytes[4:0] == 5'd0) ? 6'd32 : {1'b0, row_bytes[4:0]};
    end
  end

  assign tail_strb  = tail_strb_reg;
  assign tail_bytes = tail_bytes_reg;
  assign busy       = busy_reg;
  assign row_beats  = row_beats_reg;
  assign frame_rows = rows_reg;

endmodule
