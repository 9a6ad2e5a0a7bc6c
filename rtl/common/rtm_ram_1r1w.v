// Two-port RAM wrapper, one read port and one write port

module rtm_ram_1r1w #(
    parameter integer DATA_W = 64,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [DATA_W-1:0] rd_data
);

`ifdef RTM_ASAP7_MACROS
  localparam integer USE_MACROS = 1;
`else
  localparam integer USE_MACROS = 0;
`endif
  localparam integer FLOP_MAX_BITS = 4096;

  // Register file macros, indexed by kind
  localparam integer KIND_128X64 = 0;
  localparam integer KIND_64X64 = 1;
  localparam integer KIND_32X46 = 2;
  localparam integer KINDS = 3;

  function integer macro_width(input integer kind);
    begin
      macro_width = (kind == KIND_128X64) ? 64 : (kind == KIND_64X64) ? 64 : (kind == KIND_32X46) ? 46 : 0;
    end
  endfunction

  function integer macro_depth(input integer kind);
    begin
      macro_depth = (kind == KIND_128X64) ? 128 : (kind == KIND_64X64) ? 64 : (kind == KIND_32X46) ? 32 : 0;
    end
  endfunction

  // Area in units of 0.01 square micron, from the macro Liberty files
  function integer macro_area(input integer kind);
    begin
      macro_area = (kind == KIND_128X64) ? 27519 : (kind == KIND_64X64) ? 22932 : (kind == KIND_32X46) ? 8241 : 0;
    end
  endfunction

  function integer fold_of(input integer kind);
    integer fold;
    begin
      fold = 1;
      while (2 * fold * DATA_W <= macro_width(
          kind
      )) begin
        fold = 2 * fold;
      end
      fold_of = fold;
    end
  endfunction

  function integer cols_of(input integer kind);
    begin
      cols_of = (fold_of(kind) * DATA_W + macro_width(kind) - 1) / macro_width(kind);
    end
  endfunction

  function integer rows_of(input integer kind);
    integer lines;
    begin
      lines   = (DEPTH + fold_of(kind) - 1) / fold_of(kind);
      rows_of = (lines + macro_depth(kind) - 1) / macro_depth(kind);
    end
  endfunction

  // Pick the kind with the least macro area, then the fewest macros
  function integer best_kind(input integer kinds);
    integer kind;
    integer best;
    integer cost;
    integer best_cost;
    begin
      best = 0;
      best_cost = cols_of(0) * rows_of(0) * macro_area(0);
      for (kind = 1; kind < kinds; kind = kind + 1) begin
        cost = cols_of(kind) * rows_of(kind) * macro_area(kind);
        if (cost < best_cost) begin
          best = kind;
          best_cost = cost;
        end
      end
      best_kind = best;
    end
  endfunction

  generate
    if (USE_MACROS == 0 || DATA_W * DEPTH <= FLOP_MAX_BITS) begin : g_array

      // Behavioural array, kept as flops in synthesis when small
      reg [DATA_W-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Read before write on a colliding address returns the old word
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end

    end else begin : g_macro

      localparam integer KIND = best_kind(KINDS);
      localparam integer MACRO_W = macro_width(KIND);
      localparam integer MACRO_D = macro_depth(KIND);
      localparam integer MACRO_A = $clog2(MACRO_D);
      localparam integer FOLD = fold_of(KIND);
      localparam integer LANE_W = $clog2(FOLD);
      localparam integer COLS = cols_of(KIND);
      localparam integer ROWS = rows_of(KIND);
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer LINE_W = COLS * MACRO_W;
      localparam integer USED_W = FOLD * DATA_W;
      localparam integer FULL_W = LANE_W + MACRO_A + ROW_W;
      localparam integer EXT_W = (FULL_W > ADDR_W) ? FULL_W : ADDR_W;

      // Address bits above the tiled depth are not decoded
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ EXT_W-1:0] wr_addr_ext;
      wire [ EXT_W-1:0] rd_addr_ext;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [LINE_W-1:0] line_wr_data;
      wire [LINE_W-1:0] line_wr_mask;
      wire [ ROW_W-1:0] wr_row;
      wire [ ROW_W-1:0] rd_row;
      wire [LINE_W-1:0] row_rd_data  [0:ROWS-1];
      reg  [ ROW_W-1:0] rd_row_reg;
      // Padding columns of the last macro are never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [LINE_W-1:0] line_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */

      // Widen the addresses to the full macro address space
      assign wr_addr_ext[ADDR_W-1:0] = wr_addr;
      assign rd_addr_ext[ADDR_W-1:0] = rd_addr;
      if (EXT_W > ADDR_W) begin : g_addr_pad
        assign wr_addr_ext[EXT_W-1:ADDR_W] = {(EXT_W - ADDR_W) {1'b0}};
        assign rd_addr_ext[EXT_W-1:ADDR_W] = {(EXT_W - ADDR_W) {1'b0}};
      end

      if (ROWS > 1) begin : g_row_sel
        assign wr_row = wr_addr_ext[LANE_W+MACRO_A+:ROW_W];
        assign rd_row = rd_addr_ext[LANE_W+MACRO_A+:ROW_W];
      end else begin : g_row_one
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      // Replicate the word into every lane and mask all but the addressed one
      if (LINE_W > USED_W) begin : g_line_pad
        assign line_wr_data[LINE_W-1:USED_W] = {(LINE_W - USED_W) {1'b0}};
        assign line_wr_mask[LINE_W-1:USED_W] = {(LINE_W - USED_W) {1'b0}};
      end

      genvar lane;
      for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_lane
        assign line_wr_data[lane*DATA_W+:DATA_W] = wr_data;
        if (FOLD > 1) begin : g_mask
          assign line_wr_mask[lane*DATA_W+:DATA_W] =
              {DATA_W{wr_addr_ext[LANE_W-1:0] == lane[LANE_W-1:0]}};
        end else begin : g_all
          assign line_wr_mask[lane*DATA_W+:DATA_W] = {DATA_W{1'b1}};
        end
      end

      // Tile the folded array in depth and width
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr_en = wr_en & (wr_row == row[ROW_W-1:0]);
        wire row_rd_en = rd_en & (rd_row == row[ROW_W-1:0]);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_ext[LANE_W+:MACRO_A]),
                .rdata_out(row_rd_data[row][col*MACRO_W+:MACRO_W]),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_ext[LANE_W+:MACRO_A]),
                .wdata_in (line_wr_data[col*MACRO_W+:MACRO_W]),
                .wmask_in (line_wr_mask[col*MACRO_W+:MACRO_W])
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_ext[LANE_W+:MACRO_A]),
                .rdata_out(row_rd_data[row][col*MACRO_W+:MACRO_W]),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_ext[LANE_W+:MACRO_A]),
                .wdata_in (line_wr_data[col*MACRO_W+:MACRO_W]),
                .wmask_in (line_wr_mask[col*MACRO_W+:MACRO_W])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_ext[LANE_W+:MACRO_A]),
                .rdata_out(row_rd_data[row][col*MACRO_W+:MACRO_W]),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_ext[LANE_W+:MACRO_A]),
                .wdata_in (line_wr_data[col*MACRO_W+:MACRO_W]),
                .wmask_in (line_wr_mask[col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Register the row on a read, the macros hold their output in between
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      always @(*) begin
        line_rd_data = row_rd_data[rd_row_reg];
      end

      if (FOLD > 1) begin : g_lane_sel
        reg  [LANE_W-1:0] rd_lane_reg;
        wire [DATA_W-1:0] lane_rd_data[0:FOLD-1];

        for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_lane_rd
          assign lane_rd_data[lane] = line_rd_data[lane*DATA_W+:DATA_W];
        end

        always @(posedge clk) begin
          if (rd_en) begin
            rd_lane_reg <= rd_addr_ext[LANE_W-1:0];
          end
        end

        always @(*) begin
          rd_data = lane_rd_data[rd_lane_reg];
        end
      end else begin : g_lane_one
        always @(*) begin
          rd_data = line_rd_data[DATA_W-1:0];
        end
      end

    end
  endgenerate

endmodule
