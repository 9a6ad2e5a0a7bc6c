// Output stage checker

`include "rtm_widths.vh"

module rtm_post_sva #(
    parameter integer PCFG_W = `RTM_PCFG_W,
    parameter integer PREC_W = 128,
    parameter integer BEAT_W = 256,
    parameter integer LEVELS = 4,
    parameter integer WRITES = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     clear,
    // Only the pass kind, size and stripe width are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       PCFG_W-1:0] pcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     pyr_reg,
    input wire                     rec_mode,
    input wire                     s_rec_valid,
    input wire                     s_rec_ready,
    input wire [       PREC_W-1:0] s_rec_data,
    input wire                     s_rec_eol,
    input wire                     s_rec_eof,
    input wire [       LEVELS-1:0] s_lvl_valid,
    input wire [       LEVELS-1:0] s_lvl_ready,
    input wire [LEVELS*BEAT_W-1:0] s_lvl_data,
    input wire [       LEVELS-1:0] s_lvl_eol,
    input wire [       LEVELS-1:0] s_lvl_eof,
    input wire [       WRITES-1:0] m_wr_valid,
    input wire [       WRITES-1:0] m_wr_ready,
    input wire [WRITES*BEAT_W-1:0] m_wr_data,
    input wire [       WRITES-1:0] m_wr_eol,
    input wire [       WRITES-1:0] m_wr_eof
);

  // Shared definitions hold many constants this checker does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DIM_W = RTM_DIM_W;

  wire [2:0] kind = pcfg[RTM_PCFG_KIND_LSB+:3];
  wire striped = pcfg[RTM_PCFG_STRIPED_BIT];
  wire [DIM_W-1:0] height = pcfg[RTM_PCFG_HEIGHT_LSB+:DIM_W];
  wire pyr_kind = (kind == RTM_PASS_PYR);

  // Count the core columns of a striped pass, the whole width otherwise, and
  // chain 0's core columns of a split SOLVE pass
  wire [DIM_W-1:0] read_width = pcfg[RTM_PCFG_WIDTH_LSB+:DIM_W];
  wire [DIM_W-1:0] core_lo = striped ? pcfg[RTM_PCFG_CORE_LO_LSB+:DIM_W] : {DIM_W{1'b0}};
  wire [DIM_W-1:0] core_hi = striped ? pcfg[RTM_PCFG_CORE_HI_LSB+:DIM_W] : read_width - 1'b1;
  wire [DIM_W-1:0] cut = pcfg[RTM_PCFG_CUT_LSB+:DIM_W];
  wire lane_split = pcfg[RTM_PCFG_SPLIT_BIT] && (kind == RTM_PASS_SOLVE);
  wire [DIM_W-1:0] lane_hi = (core_hi < cut) ? core_hi : cut - 1'b1;
  wire [DIM_W-1:0] width = lane_split ? lane_hi - core_lo + 1'b1 :
                           striped ? pcfg[RTM_PCFG_SW_LSB+:DIM_W] : read_width;

  // Count beats of a row from pixels and pixels per beat
  function automatic [DIM_W-1:0] beats;
    input [DIM_W-1:0] pixels;
    input integer shift;
    begin
      beats = (pixels + (1 << shift) - 1) >> shift;
    end
  endfunction

  // Size of a pyramid level below level 0
  function automatic [DIM_W-1:0] level_size;
    input [DIM_W-1:0] size0;
    input integer level;
    begin
      level_size = (size0 + (1 << level) - 1) >> level;
    end
  endfunction

  // Row lengths of the write streams in this pass
  wire [DIM_W-1:0] wr_beats[0:WRITES-1];
  wire [DIM_W-1:0] wr_rows [0:WRITES-1];
  assign wr_beats[0] = pyr_kind ? beats(level_size(width, 1), 4) : beats(width, 2);
  assign wr_beats[1] = pyr_kind ? beats(level_size(width, 2), 4) : beats(width, 3);
  assign wr_beats[2] = pyr_kind ? beats(level_size(width, 3), 4) : beats(width, 3);
  assign wr_beats[3] = pyr_kind ? beats(level_size(width, 4), 4) : beats(width, 5);
  assign wr_rows[0]  = pyr_kind ? level_size(height, 1) : height;
  assign wr_rows[1]  = pyr_kind ? level_size(height, 2) : height;
  assign wr_rows[2]  = pyr_kind ? level_size(height, 3) : height;
  assign wr_rows[3]  = pyr_kind ? level_size(height, 4) : height;

  // Check the record input against the pass size
  rtm_stream_sva #(
      .DATA_W    (PREC_W),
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
      .row_items(width),
      .rows     (height)
  );

  // Check the protocol of every level input and write output
  genvar index;
  generate
    for (index = 0; index < LEVELS; index = index + 1) begin : g_lvl
      rtm_stream_sva #(
          .DATA_W    (BEAT_W),
          .DIM_W     (DIM_W),
          .CHECK_DIMS(1)
      ) u_lvl_in (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .valid    (s_lvl_valid[index]),
          .ready    (s_lvl_ready[index]),
          .data     (s_lvl_data[index*BEAT_W+:BEAT_W]),
          .eol      (s_lvl_eol[index]),
          .eof      (s_lvl_eof[index]),
          .row_items(wr_beats[index]),
          .rows     (wr_rows[index])
      );
    end
    for (index = 0; index < WRITES; index = index + 1) begin : g_wr
      rtm_stream_sva #(
          .DATA_W    (BEAT_W),
          .DIM_W     (DIM_W),
          .CHECK_DIMS(1)
      ) u_wr_out (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .valid    (m_wr_valid[index]),
          .ready    (m_wr_ready[index]),
          .data     (m_wr_data[index*BEAT_W+:BEAT_W]),
          .eol      (m_wr_eol[index]),
          .eof      (m_wr_eof[index]),
          .row_items(wr_beats[index]),
          .rows     (wr_rows[index])
      );
    end
  endgenerate

  // Take records only in a record pass and levels only in PYR
  a_rec_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !rec_mode |-> !s_rec_ready);
  a_lvl_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      !pyr_reg |-> s_lvl_ready == {LEVELS{1'b0}});
  a_modes_apart :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(pyr_reg && rec_mode));

  // Write G alone in GRAD and du alone in a striped SOLVE
  a_grad_wr0_only :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      kind == RTM_PASS_GRAD && !pyr_reg |-> m_wr_valid[WRITES-1:1] == {(WRITES - 1) {1'b0}});
  a_stripe_wr1_only :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      kind == RTM_PASS_SOLVE && striped && !pyr_reg |-> !m_wr_valid[0] && !m_wr_valid[2] &&
      !m_wr_valid[3]);

endmodule

bind rtm_post rtm_post_sva #(
    .PCFG_W(PCFG_W),
    .PREC_W(PREC_W),
    .BEAT_W(BEAT_W),
    .LEVELS(LEVELS),
    .WRITES(WRITES)
) u_post_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .pcfg       (pcfg),
    .pyr_reg    (pyr_reg),
    .rec_mode   (rec_mode),
    .s_rec_valid(s_rec_valid),
    .s_rec_ready(s_rec_ready),
    .s_rec_data (s_rec_data),
    .s_rec_eol  (s_rec_eol),
    .s_rec_eof  (s_rec_eof),
    .s_lvl_valid(s_lvl_valid),
    .s_lvl_ready(s_lvl_ready),
    .s_lvl_data (s_lvl_data),
    .s_lvl_eol  (s_lvl_eol),
    .s_lvl_eof  (s_lvl_eof),
    .m_wr_valid (m_wr_valid),
    .m_wr_ready (m_wr_ready),
    .m_wr_data  (m_wr_data),
    .m_wr_eol   (m_wr_eol),
    .m_wr_eof   (m_wr_eof)
);
