// Warp line cache checker

module rtm_warp_cache_sva #(
    parameter integer DIM_W  = 12,
    parameter integer ROWS   = 68,
    parameter integer ABOVE  = 32,
    parameter integer PITCH  = 480,
    parameter integer ADDR_W = 14,
    parameter integer COL_W  = 9
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                write,
    input wire [   DIM_W-1:0] row_reg,
    input wire [   DIM_W-1:0] row_last_reg,
    input wire [   COL_W-1:0] pair_last_reg,
    input wire [   DIM_W-1:0] read_row,
    input wire [   DIM_W-1:0] loaded,
    input wire [         3:0] rd_en,
    input wire [4*ADDR_W-1:0] rd_addr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BELOW = RTM_WARP_BELOW;

  // Judge every bank read against the rows the cache holds
  logic [3:0] read_ok;

  always_comb begin
    for (int bank = 0; bank < 4; bank++) begin
      int addr;
      int slot;
      int col;
      int row;
      int y;
      addr = int'(rd_addr[bank*ADDR_W+:ADDR_W]);
      slot = 2 * (addr / PITCH) + (bank >> 1);
      col = addr % PITCH;
      y = int'(read_row);
      row = 0;
      read_ok[bank] = 1'b1;
      if (rd_en[bank]) begin
        if (slot >= int'(loaded)) begin
          read_ok[bank] = 1'b0;
        end else begin
          // Newest row in the slot
          row = slot + ROWS * ((int'(loaded) - 1 - slot) / ROWS);
          if (row < y - ABOVE || row > y + BELOW || row > int'(row_last_reg)) read_ok[bank] = 1'b0;
          if (col > int'(pair_last_reg)) read_ok[bank] = 1'b0;
          if (write && (int'(row_reg) % ROWS) == slot) read_ok[bank] = 1'b0;
        end
      end
    end
  end

  // Touch only loaded rows of the window, never a slot being loaded
  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || clear) &read_ok);

  // Overwrite only a row below every window still to be read
  a_write_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      write |-> {1'b0, row_reg} + ABOVE[DIM_W:0] < {1'b0, read_row} + ROWS[DIM_W:0]);

  a_loaded_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      write |-> loaded == row_reg && row_reg <= row_last_reg);

endmodule

bind rtm_warp_cache rtm_warp_cache_sva #(
    .DIM_W (DIM_W),
    .ROWS  (ROWS),
    .ABOVE (ABOVE),
    .PITCH (PITCH),
    .ADDR_W(ADDR_W),
    .COL_W (COL_W)
) u_cache_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .write        (write),
    .row_reg      (row_reg),
    .row_last_reg (row_last_reg),
    .pair_last_reg(pair_last_reg),
    .read_row     (read_row),
    .loaded       (loaded),
    .rd_en        (rd_en),
    .rd_addr      (rd_addr)
);
