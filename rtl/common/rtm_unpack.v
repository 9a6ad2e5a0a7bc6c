// Beat to pixel stream conversion

module rtm_unpack #(
    parameter integer PIX_W  = 32,
    parameter integer BEAT_W = 256,
    parameter integer DIM_W  = 12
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
    output wire [ PIX_W-1:0] m_pix_data,
    output wire              m_pix_eol,
    output wire              m_pix_eof
);

  localparam integer PPB = BEAT_W / PIX_W;
  localparam integer LANE_W = (PPB > 1) ? $clog2(PPB) : 1;

  reg  [BEAT_W-1:0] beat_reg;
  reg               beat_valid_reg;
  reg               beat_eof_reg;
  reg  [LANE_W-1:0] lane_reg;
  reg  [ DIM_W-1:0] col_reg;

  wire              row_last = (col_reg == row_pixels - 1'b1);
  wire              beat_last = row_last || (lane_reg == PPB[LANE_W-1:0] - 1'b1);
  wire              pop = beat_valid_reg & m_pix_ready;

  assign m_pix_valid  = beat_valid_reg;
  assign m_pix_data   = beat_reg[PIX_W-1:0];
  assign m_pix_eol    = row_last;
  assign m_pix_eof    = row_last & beat_eof_reg;
  assign s_beat_ready = ~beat_valid_reg | (pop & beat_last);

  // Load a beat, then shift one pixel out a clock
  always @(posedge clk) begin
    if (s_beat_valid && s_beat_ready) begin
      beat_reg     <= s_beat_data;
      beat_eof_reg <= s_beat_eof;
    end else if (pop) begin
      beat_reg <= beat_reg >> PIX_W;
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
        lane_reg <= beat_last ? {LANE_W{1'b0}} : lane_reg + 1'b1;
        col_reg  <= row_last ? {DIM_W{1'b0}} : col_reg + 1'b1;
      end
    end
  end

endmodule
