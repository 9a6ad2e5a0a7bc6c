// Single-port RAM wrapper

module rtm_ram_1p #(
    parameter integer DATA_W = 64,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wr_data,
    output reg  [DATA_W-1:0] rd_data
);

`ifdef RTM_ASAP7_MACROS
  localparam integer USE_MACROS = 1;
`else
  localparam integer USE_MACROS = 0;
`endif
  localparam integer FLOP_MAX_BITS = 4096;

  // One-port SRAM macros, indexed by kind
  localparam integer KIND_256X256 = 0;
  localparam integer KIND_2048X39 = 1;
  localparam integer KIND_128X64 = 2;
  localparam integer KIND_256X32 = 3;
  localparam integer KINDS = 4;

  function integer macro_width(input integer kind);
    begin
      macro_width = (kind == KIND_256X256) ? 256 :
                    (kind == KIND_2048X39) ? 39 :
                    (kind == KIND_128X64) ? 64 :
                    (kind == KIND_256X32) ? 32 : 0;
    end
  endfunction

  function integer macro_depth(input integer kind);
    begin
      macro_depth = (kind == KIND_256X256) ? 256 :
                    (kind == KIND_2048X39) ? 2048 :
                    (kind == KIND_128X64) ? 128 :
                    (kind == KIND_256X32) ? 256 : 0;
    end
  endfunction

  // Area in units of 0.01 square micron, from the macro Liberty files
  function integer macro_area(input integer kind);
    begin
      macro_area = (kind == KIND_256X256) ? 275188 :
                   (kind == KIND_2048X39) ? 335386 :
                   (kind == KIND_128X64) ? 34399 :
                   (kind == KIND_256X32) ? 34399 : 0;
    end
  endfunction

  function integer cols_of(input integer kind);
    begin
      cols_of = (DATA_W + macro_width(kind) - 1) / macro_width(kind);
    end
  endfunction

  function integer rows_of(input integer kind);
    begin
      rows_of = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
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
        if (en) begin
          if (we) begin
            mem[addr] <= wr_data;
          end else begin
            rd_data <= mem[addr];
          end
        end
      end

    end else begin : g_macro

      localparam integer KIND = best_kind(KINDS);
      localparam integer MACRO_W = macro_width(KIND);
      localparam integer MACRO_D = macro_depth(KIND);
      localparam integer MACRO_A = $clog2(MACRO_D);
      localparam integer COLS = cols_of(KIND);
      localparam integer ROWS = rows_of(KIND);
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer LINE_W = COLS * MACRO_W;
      localparam integer FULL_W = MACRO_A + ROW_W;
      localparam integer EXT_W = (FULL_W > ADDR_W) ? FULL_W : ADDR_W;

      // Address bits above the tiled depth are not decoded
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ EXT_W-1:0] addr_ext;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [LINE_W-1:0] line_wr_data;
      wire [ ROW_W-1:0] row_sel;
      wire [LINE_W-1:0] row_rd_data  [0:ROWS-1];
      reg  [ ROW_W-1:0] rd_row_reg;
      // Padding columns of the last macro are never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [LINE_W-1:0] line_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */

      // Widen the address and the data to the macro tiles
      assign addr_ext[ADDR_W-1:0] = addr;
      if (EXT_W > ADDR_W) begin : g_addr_pad
        assign addr_ext[EXT_W-1:ADDR_W] = {(EXT_W - ADDR_W) {1'b0}};
      end

      assign line_wr_data[DATA_W-1:0] = wr_data;
      if (LINE_W > DATA_W) begin : g_line_pad
        assign line_wr_data[LINE_W-1:DATA_W] = {(LINE_W - DATA_W) {1'b0}};
      end

      if (ROWS > 1) begin : g_row_sel
        assign row_sel = addr_ext[MACRO_A+:ROW_W];
      end else begin : g_row_one
        assign row_sel = 1'b0;
      end

      // Tile the array in depth and width
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en & (row_sel == row[ROW_W-1:0]);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (KIND == KIND_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_ext[MACRO_A-1:0]),
                .wd_in  (line_wr_data[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rd_data[row][col*MACRO_W+:MACRO_W])
            );
          end else if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_ext[MACRO_A-1:0]),
                .wd_in  (line_wr_data[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rd_data[row][col*MACRO_W+:MACRO_W])
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_ext[MACRO_A-1:0]),
                .wd_in  (line_wr_data[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rd_data[row][col*MACRO_W+:MACRO_W])
            );
          end else begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_ext[MACRO_A-1:0]),
                .wd_in  (line_wr_data[col*MACRO_W+:MACRO_W]),
                .rd_out (row_rd_data[row][col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Register the row on a read, the macros hold their output in between
      always @(posedge clk) begin
        if (en & ~we) begin
          rd_row_reg <= row_sel;
        end
      end

      always @(*) begin
        line_rd_data = row_rd_data[rd_row_reg];
        rd_data = line_rd_data[DATA_W-1:0];
      end

    end
  endgenerate

endmodule
