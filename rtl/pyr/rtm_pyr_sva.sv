// Pyramid checker

`include "rtm_widths.vh"

module rtm_pyr_sva #(
    parameter integer PCFG_W = `RTM_PCFG_W,
    parameter integer BEAT_W = 256,
    parameter integer LEVELS = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     clear,
    // Only the pass size is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       PCFG_W-1:0] pcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     open_reg,
    input wire                     s_in_valid,
    input wire                     s_in_ready,
    input wire [       BEAT_W-1:0] s_in_data,
    input wire                     s_in_eol,
    input wire                     s_in_eof,
    input wire [       LEVELS-1:0] m_lvl_valid,
    input wire [       LEVELS-1:0] m_lvl_ready,
    input wire [LEVELS*BEAT_W-1:0] m_lvl_data,
    input wire [       LEVELS-1:0] m_lvl_eol,
    input wire [       LEVELS-1:0] m_lvl_eof
);

  localparam integer DIM_W = 12;
  localparam integer WIDTH_LSB = 6;
  localparam integer HEIGHT_LSB = 18;
  localparam integer BEAT_SHIFT = 4;

  wire [DIM_W-1:0] width = pcfg[WIDTH_LSB+:DIM_W];
  wire [DIM_W-1:0] height = pcfg[HEIGHT_LSB+:DIM_W];

  // Size of a level, halved and rounded up per level
  function automatic [DIM_W-1:0] level_size;
    input [DIM_W-1:0] size0;
    input integer level;
    begin
      level_size = (size0 + (1 << level) - 1) >> level;
    end
  endfunction

  // Beats of a row of 16 pixels each
  function automatic [DIM_W-1:0] beats;
    input [DIM_W-1:0] pixels;
    begin
      beats = (pixels + (1 << BEAT_SHIFT) - 1) >> BEAT_SHIFT;
    end
  endfunction

  // Check the level-0 input and every level output against the sizes
  rtm_stream_sva #(
      .DATA_W    (BEAT_W),
      .DIM_W     (DIM_W),
      .CHECK_DIMS(1)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .valid    (s_in_valid),
      .ready    (s_in_ready),
      .data     (s_in_data),
      .eol      (s_in_eol),
      .eof      (s_in_eof),
      .row_items(beats(width)),
      .rows     (height)
  );

  genvar index;
  generate
    for (index = 0; index < LEVELS; index = index + 1) begin : g_lvl
      rtm_stream_sva #(
          .DATA_W    (BEAT_W),
          .DIM_W     (DIM_W),
          .CHECK_DIMS(1)
      ) u_lvl (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .valid    (m_lvl_valid[index]),
          .ready    (m_lvl_ready[index]),
          .data     (m_lvl_data[index*BEAT_W+:BEAT_W]),
          .eol      (m_lvl_eol[index]),
          .eof      (m_lvl_eof[index]),
          .row_items(beats(level_size(width, index + 1))),
          .rows     (level_size(height, index + 1))
      );
    end
  endgenerate

  // Take level 0 only while the frame is open
  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !open_reg |-> !s_in_ready);

endmodule

bind rtm_pyr rtm_pyr_sva #(
    .PCFG_W(PCFG_W),
    .BEAT_W(BEAT_W),
    .LEVELS(LEVELS)
) u_pyr_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .pcfg       (pcfg),
    .open_reg   (open_reg),
    .s_in_valid (s_in_valid),
    .s_in_ready (s_in_ready),
    .s_in_data  (s_in_data),
    .s_in_eol   (s_in_eol),
    .s_in_eof   (s_in_eof),
    .m_lvl_valid(m_lvl_valid),
    .m_lvl_ready(m_lvl_ready),
    .m_lvl_data (m_lvl_data),
    .m_lvl_eol  (m_lvl_eol),
    .m_lvl_eof  (m_lvl_eof)
);
