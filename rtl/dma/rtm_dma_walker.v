// Two-dimensional burst walker

module rtm_dma_walker #(
    parameter integer ADDR_W  = 32,
    parameter integer BEATS_W = 12,
    parameter integer DIM_W   = 12
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               start,
    input  wire [ ADDR_W-1:0] base,
    input  wire [BEATS_W-1:0] row_beats,
    input  wire [  DIM_W-1:0] rows,
    input  wire [ ADDR_W-1:0] stride,
    input  wire               take,
    output wire               burst_valid,
    output wire [ ADDR_W-1:0] burst_addr,
    output wire [        3:0] burst_len,
    output wire               burst_row_end,
    output wire               burst_last
);

  localparam integer BEAT_SHIFT = 5;
  localparam integer PAGE_SHIFT = 12;
  localparam integer PAGE_BEATS = 1 << (PAGE_SHIFT - BEAT_SHIFT);
  localparam integer MAX_BEATS = 16;
  localparam integer CNT_W = 8;

  reg active_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [ADDR_W-1:0] next_row_reg;
  reg [ADDR_W-1:0] stride_reg;
  reg [BEATS_W-1:0] row_beats_reg;
  reg [BEATS_W-1:0] beats_left_reg;
  reg [DIM_W-1:0] rows_left_reg;

  reg out_valid_reg;
  reg [ADDR_W-1:0] out_addr_reg;
  reg [3:0] out_len_reg;
  reg out_row_end_reg;
  reg out_last_reg;

  // Size the next burst: row remainder, 16 beats, 4 KiB page
  wire [CNT_W-1:0] page_left = PAGE_BEATS[CNT_W-1:0] - {1'b0, addr_reg[PAGE_SHIFT-1:BEAT_SHIFT]};
  wire [  CNT_W-1:0] row_cap = (beats_left_reg < MAX_BEATS[BEATS_W-1:0]) ?
                               beats_left_reg[CNT_W-1:0] : MAX_BEATS[CNT_W-1:0];
  wire [CNT_W-1:0] len = (page_left < row_cap) ? page_left : row_cap;
  wire row_end = ({{(BEATS_W - CNT_W) {1'b0}}, len} == beats_left_reg);
  wire last_row = (rows_left_reg == {{(DIM_W - 1) {1'b0}}, 1'b1});
  wire load = active_reg & (~out_valid_reg | take);

  assign burst_valid   = out_valid_reg;
  assign burst_addr    = out_addr_reg;
  assign burst_len     = out_len_reg;
  assign burst_row_end = out_row_end_reg;
  assign burst_last    = out_last_reg;

  // Walk rows and bursts
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg    <= 1'b0;
      out_valid_reg <= 1'b0;
    end else if (start) begin
      active_reg    <= 1'b1;
      out_valid_reg <= 1'b0;
    end else begin
      if (load) begin
        out_valid_reg <= 1'b1;
        if (row_end && last_row) begin
          active_reg <= 1'b0;
        end
      end else if (take) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // Position registers
  always @(posedge clk) begin
    if (start) begin
      addr_reg       <= base;
      next_row_reg   <= base + stride;
      stride_reg     <= stride;
      row_beats_reg  <= row_beats;
      beats_left_reg <= row_beats;
      rows_left_reg  <= rows;
    end else if (load) begin
      if (row_end) begin
        addr_reg       <= next_row_reg;
        next_row_reg   <= next_row_reg + stride_reg;
        beats_left_reg <= row_beats_reg;
        rows_left_reg  <= rows_left_reg - 1'b1;
      end else begin
        addr_reg <= addr_reg + {{(ADDR_W - CNT_W - BEAT_SHIFT) {1'b0}}, len, {BEAT_SHIFT{1'b0}}};
        beats_left_reg <= beats_left_reg - {{(BEATS_W - CNT_W) {1'b0}}, len};
      end
    end
  end

  // Burst slot
  always @(posedge clk) begin
    if (load) begin
      out_addr_reg    <= addr_reg;
      out_len_reg     <= len[3:0] - 1'b1;
      out_row_end_reg <= row_end;
      out_last_reg    <= row_end & last_row;
    end
  end

endmodule
