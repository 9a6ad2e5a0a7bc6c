// Warp line cache

module rtm_warp_cache #(
    parameter integer LINE_W = 960,
    parameter integer DIM_W  = 12,
    parameter integer ROWS   = 68,
    parameter integer ABOVE  = 32,
    parameter integer PITCH  = (LINE_W + 1) / 2,
    parameter integer DEPTH  = (ROWS / 2) * PITCH,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire             start,
    input wire             cfg_enable,
    input wire [DIM_W-1:0] cfg_width,
    input wire [DIM_W-1:0] cfg_height,

    input  wire         s_beat_valid,
    output wire         s_beat_ready,
    input  wire [255:0] s_beat_data,
    // Row and frame ends are recounted here and checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         s_beat_eol,
    input  wire         s_beat_eof,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire [DIM_W-1:0] read_row,
    output wire [DIM_W-1:0] loaded,

    input  wire [         3:0] rd_en,
    input  wire [4*ADDR_W-1:0] rd_addr,
    output wire [    4*16-1:0] rd_data
);

  localparam integer PIX_W = 16;
  localparam integer PAIRS_PER_BEAT = 256 / (2 * PIX_W);
  localparam integer PAIR_IDX_W = $clog2(PAIRS_PER_BEAT);
  localparam integer SLOT_W = $clog2(ROWS);
  localparam integer COL_W = $clog2(PITCH);

  reg active_reg;
  reg [DIM_W-1:0] row_last_reg;
  reg [COL_W-1:0] pair_last_reg;
  reg [255:0] beat_reg;
  reg beat_valid_reg;
  reg [PAIR_IDX_W-1:0] pair_reg;
  reg [COL_W-1:0] col_pair_reg;
  reg [DIM_W-1:0] row_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [ADDR_W-1:0] base_reg;

  // A level row never exceeds the line length, and odd widths round up to whole pairs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIM_W-1:0] width_last = cfg_width - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write a row only once its slot has left every window still to be read
  wire credit = ({1'b0, row_reg} + ABOVE[DIM_W:0] < {1'b0, read_row} + ROWS[DIM_W:0]);
  wire write = active_reg && beat_valid_reg && credit;
  wire row_done = (col_pair_reg == pair_last_reg);
  wire beat_done = (pair_reg == PAIRS_PER_BEAT[PAIR_IDX_W-1:0] - 1'b1) || row_done;
  wire slot_last = (slot_reg == ROWS[SLOT_W-1:0] - 1'b1);
  wire [ADDR_W-1:0] wr_addr = base_reg + {{(ADDR_W - COL_W) {1'b0}}, col_pair_reg};
  wire [PIX_W-1:0] even_pix = beat_reg[pair_reg*2*PIX_W+:PIX_W];
  wire [PIX_W-1:0] odd_pix = beat_reg[pair_reg*2*PIX_W+PIX_W+:PIX_W];

  assign s_beat_ready = active_reg && (!beat_valid_reg || (write && beat_done));
  assign loaded = row_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      rtm_ram_1r1w #(
          .DATA_W(PIX_W),
          .DEPTH (DEPTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write && (row_reg[0] == bank[1])),
          .wr_addr(wr_addr),
          .wr_data(bank[0] ? odd_pix : even_pix),
          .rd_en  (rd_en[bank]),
          .rd_addr(rd_addr[bank*ADDR_W+:ADDR_W]),
          .rd_data(rd_data[bank*PIX_W+:PIX_W])
      );
    end
  endgenerate

  // Fill rows in order, one column pair a clock
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg     <= 1'b0;
      row_last_reg   <= {DIM_W{1'b0}};
      pair_last_reg  <= {COL_W{1'b0}};
      beat_valid_reg <= 1'b0;
      pair_reg       <= {PAIR_IDX_W{1'b0}};
      col_pair_reg   <= {COL_W{1'b0}};
      row_reg        <= {DIM_W{1'b0}};
      slot_reg       <= {SLOT_W{1'b0}};
      base_reg       <= {ADDR_W{1'b0}};
    end else if (start) begin
      active_reg     <= cfg_enable;
      row_last_reg   <= cfg_height - 1'b1;
      pair_last_reg  <= width_last[COL_W:1];
      beat_valid_reg <= 1'b0;
      pair_reg       <= {PAIR_IDX_W{1'b0}};
      col_pair_reg   <= {COL_W{1'b0}};
      row_reg        <= {DIM_W{1'b0}};
      slot_reg       <= {SLOT_W{1'b0}};
      base_reg       <= {ADDR_W{1'b0}};
    end else begin
      if (s_beat_valid && s_beat_ready) begin
        beat_valid_reg <= 1'b1;
      end else if (write && beat_done) begin
        beat_valid_reg <= 1'b0;
      end
      if (write) begin
        pair_reg     <= beat_done ? {PAIR_IDX_W{1'b0}} : pair_reg + 1'b1;
        col_pair_reg <= row_done ? {COL_W{1'b0}} : col_pair_reg + 1'b1;
        if (row_done) begin
          row_reg  <= row_reg + 1'b1;
          slot_reg <= slot_last ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
          if (slot_last) begin
            base_reg <= {ADDR_W{1'b0}};
          end else if (slot_reg[0]) begin
            base_reg <= base_reg + PITCH[ADDR_W-1:0];
          end
          if (row_reg == row_last_reg) begin
            active_reg <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_beat_valid && s_beat_ready) begin
      beat_reg <= s_beat_data;
    end
  end

endmodule
