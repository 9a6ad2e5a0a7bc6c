// Beat to pixel stream conversion

module rtm_unpack #(
    parameter integer PIX_W  = 32,
    parameter integer BEAT_W = 256,
    parameter integer DIM_W  = 12,
    parameter integer TWO    = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire [ DIM_W-1:0] row_pixels,
    input  wire              s_beat_valid,
    output wire              s_beat_ready,
    input  wire [BEAT_W-1:0] s_beat_data,
    // The row end is recounted here, the beat flag is checked by the stream checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire              s_beat_eol,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire              s_beat_eof,
    output wire              m_pix_valid,
    input  wire              m_pix_ready,
    output wire [((TWO != 0) ? 2 : 1)*PIX_W-1:0] m_pix_data,
    output wire              m_pix_two,
    output wire              m_pix_eol,
    output wire              m_pix_eof
);

  localparam integer PPB = BEAT_W / PIX_W;
  localparam integer LANE_W = (PPB > 1) ? $clog2(PPB) : 1;
  localparam integer STEP = (TWO != 0) ? 2 : 1;

  reg  [BEAT_W-1:0] beat_reg;
  reg               beat_valid_reg;
  reg               beat_eof_reg;
  reg  [LANE_W-1:0] lane_reg;
  reg  [ DIM_W-1:0] col_reg;

  wire              row_last = (col_reg == row_pixels - 1'b1);
  wire              pair_last = (TWO != 0) && (col_reg == row_pixels - {{(DIM_W - 2) {1'b0}}, 2'd2});
  wire              xfer_last = row_last | pair_last;
  wire              beat_last = xfer_last || (lane_reg == PPB[LANE_W-1:0] - STEP[LANE_W-1:0]);
  wire              pop = beat_valid_reg & m_pix_ready;

  assign m_pix_valid  = beat_valid_reg;
  assign m_pix_eol    = xfer_last;
  assign m_pix_eof    = xfer_last & beat_eof_reg;
  assign s_beat_ready = ~beat_valid_reg | (pop & beat_last);

  // Send a pair unless one pixel of the row is left, and zero the upper half then
  generate
    if (TWO != 0) begin : g_two
      assign m_pix_two  = ~row_last;
      assign m_pix_data = {beat_reg[PIX_W+:PIX_W] & {PIX_W{~row_last}}, beat_reg[PIX_W-1:0]};
    end else begin : g_one
      assign m_pix_two  = 1'b0;
      assign m_pix_data = beat_reg[PIX_W-1:0];
    end
  endgenerate

  // Load a beat, then shift STEP pixels out a clock
  always @(posedge clk) begin
    if (s_beat_valid && s_beat_ready) begin
      beat_reg     <= s_beat_data;
      beat_eof_reg <= s_beat_eof;
    end else if (pop) begin
      beat_reg <= beat_reg >> (STEP * PIX_W);
    end
  end

  // Count lanes and columns
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_valid_reg <= 1'b0;
      lane_reg       <= {LANE_W{1'b0}};
      col_reg        <= {DIM_W{1'b0}};
    end else begin
      if (s_beat_valid && s_beat_ready) begin
        beat_valid_reg <= 1'b1;
      end else if (pop && beat_last) begin
        beat_valid_reg <= 1'b0;
      end
      if (pop) begin
        lane_reg <= beat_last ? {LANE_W{1'b0}} : lane_reg + STEP[LANE_W-1:0];
        col_reg  <= xfer_last ? {DIM_W{1'b0}} : col_reg + STEP[DIM_W-1:0];
      end
    end
  end

endmodule
