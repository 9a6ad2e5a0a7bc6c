// Luma pyramid, levels built in cascade

`include "rtm_widths.vh"

module rtm_pyr #(
    parameter integer LINE_W = 960,
    parameter integer PCFG_W = `RTM_PCFG_W,
    parameter integer BEAT_W = 256,
    parameter integer LEVELS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     pass_start,
    // Kind, size, levels and kernel are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       PCFG_W-1:0] pcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     s_in_valid,
    output wire                     s_in_ready,
    input  wire [       BEAT_W-1:0] s_in_data,
    // Rows and the frame are counted against the pass size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     s_in_eol,
    input  wire                     s_in_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [       LEVELS-1:0] m_lvl_valid,
    input  wire [       LEVELS-1:0] m_lvl_ready,
    output wire [LEVELS*BEAT_W-1:0] m_lvl_data,
    output wire [       LEVELS-1:0] m_lvl_eol,
    output wire [       LEVELS-1:0] m_lvl_eof
);

  // Shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DIM_W = RTM_DIM_W;
  localparam integer PW = RTM_LUMA_W;
  localparam integer GROUP = 4;
  localparam integer GROUPS = BEAT_W / (GROUP * PW);

  // Pass settings
  reg     [   DIM_W-1:0] width_reg                                                  [0:LEVELS-1];
  reg     [   DIM_W-1:0] height_reg                                                 [0:LEVELS-1];
  reg     [         8:0] k0_reg;
  reg     [         7:0] k1_reg;
  reg     [         7:0] k2_reg;
  reg     [  LEVELS-1:0] enable_reg;
  reg     [  LEVELS-1:0] start_reg;
  reg                    open_reg;

  // Level-0 beat, four pixels a clock
  reg     [  BEAT_W-1:0] beat_reg;
  reg                    beat_valid_reg;
  reg     [         1:0] group_reg;
  reg     [   DIM_W-1:0] col_reg;
  reg     [   DIM_W-1:0] row_reg;

  wire    [   DIM_W-1:0] width0 = pcfg[RTM_PCFG_WIDTH_LSB+:DIM_W];
  wire    [   DIM_W-1:0] height0 = pcfg[RTM_PCFG_HEIGHT_LSB+:DIM_W];
  wire    [         2:0] nlevels = pcfg[RTM_PCFG_NLEVELS_LSB+:3];

  // Group of four, the pixels past the row end replicate the last one
  wire    [   DIM_W-1:0] left_in_row = width_reg[0] - col_reg - 1'b1;
  wire                   group_eol = (left_in_row < GROUP[DIM_W-1:0]);
  wire                   group_eof = group_eol & (row_reg == height_reg[0] - 1'b1);
  wire                   group_last = group_eol | (group_reg == GROUPS[1:0] - 1'b1);
  wire    [GROUP*PW-1:0] group_raw = beat_reg[group_reg*GROUP*PW+:GROUP*PW];
  reg     [GROUP*PW-1:0] group_pix;
  integer                index;
  always @(*) begin
    for (index = 0; index < GROUP; index = index + 1) begin
      if (index > left_in_row) begin
        group_pix[index*PW+:PW] = {group_raw[left_in_row[1:0]*PW+:RTM_L0_BITS], 6'd0};
      end else begin
        group_pix[index*PW+:PW] = {group_raw[index*PW+:RTM_L0_BITS], 6'd0};
      end
    end
  end

  // Level streams between the stages
  wire [  LEVELS-1:0] in_valid;
  wire [  LEVELS-1:0] in_ready;
  wire [  LEVELS-1:0] in_eol;
  wire [  LEVELS-1:0] in_eof;
  wire [GROUP*PW-1:0] in0_data;
  wire [    2*PW-1:0] in_pair_data                           [1:LEVELS-1];
  wire [  LEVELS-1:0] out_valid;
  wire [  LEVELS-1:0] out_ready;
  wire [  LEVELS-1:0] out_eol;
  wire [  LEVELS-1:0] out_eof;
  wire [    2*PW-1:0] out0_data;
  // Lane 0 is always valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         1:0] out0_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      PW-1:0] out_pix_data                           [1:LEVELS-1];
  wire [  LEVELS-1:0] pack_valid;
  wire [  LEVELS-1:0] pack_ready;
  // The last level has no next level
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  LEVELS-1:0] next_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  LEVELS-1:0] next_ready;

  wire                take_group = in_valid[0] & in_ready[0];

  assign s_in_ready  = open_reg & (~beat_valid_reg | (take_group & group_last));
  assign in_valid[0] = beat_valid_reg;
  assign in0_data    = group_pix;
  assign in_eol[0]   = group_eol;
  assign in_eof[0]   = group_eof;

  // Latch the pass settings and level sizes
  integer level;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      enable_reg <= {LEVELS{1'b0}};
      start_reg  <= {LEVELS{1'b0}};
      k0_reg     <= 9'd0;
      k1_reg     <= 8'd0;
      k2_reg     <= 8'd0;
      for (level = 0; level < LEVELS; level = level + 1) begin
        width_reg[level]  <= {DIM_W{1'b0}};
        height_reg[level] <= {DIM_W{1'b0}};
      end
    end else begin
      start_reg <= {LEVELS{1'b0}};
      if (pass_start) begin
        k0_reg <= pcfg[RTM_PCFG_K0_LSB+:9];
        k1_reg <= pcfg[RTM_PCFG_K1_LSB+:8];
        k2_reg <= pcfg[RTM_PCFG_K2_LSB+:8];
        width_reg[0] <= width0;
        height_reg[0] <= height0;
        for (level = 1; level < LEVELS; level = level + 1) begin
          width_reg[level]  <= (width0 + (1 << level) - 1) >> level;
          height_reg[level] <= (height0 + (1 << level) - 1) >> level;
        end
        for (level = 0; level < LEVELS; level = level + 1) begin
          enable_reg[level] <= (pcfg[RTM_PCFG_KIND_LSB+:3] == RTM_PASS_PYR) && (level < nlevels);
          start_reg[level]  <= (pcfg[RTM_PCFG_KIND_LSB+:3] == RTM_PASS_PYR) && (level < nlevels);
        end
      end
    end
  end

  // Walk the level-0 frame a group at a time
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      open_reg       <= 1'b0;
      beat_valid_reg <= 1'b0;
      group_reg      <= 2'd0;
      col_reg        <= {DIM_W{1'b0}};
      row_reg        <= {DIM_W{1'b0}};
    end else if (start_reg[0]) begin
      open_reg       <= 1'b1;
      beat_valid_reg <= 1'b0;
      group_reg      <= 2'd0;
      col_reg        <= {DIM_W{1'b0}};
      row_reg        <= {DIM_W{1'b0}};
    end else begin
      if (s_in_valid && s_in_ready) begin
        beat_valid_reg <= 1'b1;
      end else if (take_group && group_last) begin
        beat_valid_reg <= 1'b0;
      end
      if (take_group) begin
        group_reg <= group_last ? 2'd0 : group_reg + 1'b1;
        if (group_eol) begin
          col_reg <= {DIM_W{1'b0}};
          row_reg <= row_reg + 1'b1;
          if (group_eof) begin
            open_reg <= 1'b0;
          end
        end else begin
          col_reg <= col_reg + GROUP[DIM_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_in_valid && s_in_ready) begin
      beat_reg <= s_in_data;
    end
  end

  // Level 1 takes four pixels a clock
  rtm_pyr_level #(
      .LANES(2),
      .OUT_W(LINE_W),
      .DIM_W(DIM_W)
  ) u_level1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (start_reg[0]),
      .width  (width_reg[0]),
      .height (height_reg[0]),
      .k0     (k0_reg),
      .k1     (k1_reg),
      .k2     (k2_reg),
      .s_valid(in_valid[0]),
      .s_ready(in_ready[0]),
      .s_data (in0_data),
      .s_eol  (in_eol[0]),
      .s_eof  (in_eof[0]),
      .m_valid(out_valid[0]),
      .m_ready(out_ready[0]),
      .m_data (out0_data),
      .m_mask (out0_mask),
      .m_eol  (out_eol[0]),
      .m_eof  (out_eof[0])
  );

  // Fork each level to its beat stream and to the next level
  genvar lvl;
  generate
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin : g_fork
      wire use_next = (lvl < LEVELS - 1) ? enable_reg[(lvl+1)%LEVELS] : 1'b0;

      assign pack_valid[lvl] = out_valid[lvl] & (~use_next | next_ready[lvl]);
      assign next_valid[lvl] = out_valid[lvl] & use_next & pack_ready[lvl];
      assign out_ready[lvl]  = pack_ready[lvl] & (~use_next | next_ready[lvl]);
    end

    // Level 1 packs pixel pairs, its odd last pixel leaves a zero lane
    rtm_pack #(
        .PIX_W (2 * PW),
        .BEAT_W(BEAT_W)
    ) u_pack1 (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (clear),
        .s_pix_valid (pack_valid[0]),
        .s_pix_ready (pack_ready[0]),
        .s_pix_data  ({out0_mask[1] ? out0_data[PW+:PW] : {PW{1'b0}}, out0_data[0+:PW]}),
        .s_pix_eol   (out_eol[0]),
        .s_pix_eof   (out_eof[0]),
        .m_beat_valid(m_lvl_valid[0]),
        .m_beat_ready(m_lvl_ready[0]),
        .m_beat_data (m_lvl_data[0+:BEAT_W]),
        .m_beat_eol  (m_lvl_eol[0]),
        .m_beat_eof  (m_lvl_eof[0])
    );

    // Level 1 pairs feed level 2 directly
    if (LEVELS > 1) begin : g_link1
      assign in_valid[1]     = next_valid[0];
      assign next_ready[0]   = in_ready[1];
      assign in_pair_data[1] = out0_data;
      assign in_eol[1]       = out_eol[0];
      assign in_eof[1]       = out_eof[0];
    end

    // Deeper levels take a pair a clock at most
    for (lvl = 1; lvl < LEVELS; lvl = lvl + 1) begin : g_level
      // Single-lane outputs have no padding
      /* verilator lint_off UNUSEDSIGNAL */
      wire mask;
      /* verilator lint_on UNUSEDSIGNAL */

      rtm_pyr_level #(
          .LANES(1),
          .OUT_W((LINE_W + (1 << lvl) - 1) >> lvl),
          .DIM_W(DIM_W)
      ) u_level (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (clear),
          .start  (start_reg[lvl]),
          .width  (width_reg[lvl]),
          .height (height_reg[lvl]),
          .k0     (k0_reg),
          .k1     (k1_reg),
          .k2     (k2_reg),
          .s_valid(in_valid[lvl]),
          .s_ready(in_ready[lvl]),
          .s_data (in_pair_data[lvl]),
          .s_eol  (in_eol[lvl]),
          .s_eof  (in_eof[lvl]),
          .m_valid(out_valid[lvl]),
          .m_ready(out_ready[lvl]),
          .m_data (out_pix_data[lvl]),
          .m_mask (mask),
          .m_eol  (out_eol[lvl]),
          .m_eof  (out_eof[lvl])
      );

      rtm_pack #(
          .PIX_W (PW),
          .BEAT_W(BEAT_W)
      ) u_pack (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (clear),
          .s_pix_valid (pack_valid[lvl]),
          .s_pix_ready (pack_ready[lvl]),
          .s_pix_data  (out_pix_data[lvl]),
          .s_pix_eol   (out_eol[lvl]),
          .s_pix_eof   (out_eof[lvl]),
          .m_beat_valid(m_lvl_valid[lvl]),
          .m_beat_ready(m_lvl_ready[lvl]),
          .m_beat_data (m_lvl_data[lvl*BEAT_W+:BEAT_W]),
          .m_beat_eol  (m_lvl_eol[lvl]),
          .m_beat_eof  (m_lvl_eof[lvl])
      );

      if (lvl < LEVELS - 1) begin : g_pair
        rtm_pyr_pair u_pair (
            .clk    (clk),
            .rst_n  (rst_n),
            .clear  (clear),
            .s_valid(next_valid[lvl]),
            .s_ready(next_ready[lvl]),
            .s_data (out_pix_data[lvl]),
            .s_eol  (out_eol[lvl]),
            .s_eof  (out_eof[lvl]),
            .m_valid(in_valid[lvl+1]),
            .m_ready(in_ready[lvl+1]),
            .m_data (in_pair_data[lvl+1]),
            .m_eol  (in_eol[lvl+1]),
            .m_eof  (in_eof[lvl+1])
        );
      end else begin : g_last
        assign next_ready[lvl] = 1'b0;
      end
    end
  endgenerate

endmodule
