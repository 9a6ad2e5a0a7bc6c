// Stream protocol checker

module rtm_stream_sva #(
    parameter integer DATA_W     = 32,
    parameter integer DIM_W      = 12,
    parameter integer CHECK_DIMS = 1
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              valid,
    input wire              ready,
    input wire [DATA_W-1:0] data,
    input wire              eol,
    input wire              eof,
    input wire [ DIM_W-1:0] row_items,
    input wire [ DIM_W-1:0] rows
);

  reg [DIM_W-1:0] col_reg;
  reg [DIM_W-1:0] row_reg;

  wire            xfer = valid & ready;

  // Count items of the current frame
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      col_reg <= {DIM_W{1'b0}};
      row_reg <= {DIM_W{1'b0}};
    end else if (xfer) begin
      if (eol) begin
        col_reg <= {DIM_W{1'b0}};
        row_reg <= eof ? {DIM_W{1'b0}} : row_reg + 1'b1;
      end else begin
        col_reg <= col_reg + 1'b1;
      end
    end
  end

  // Hold valid and payload until accepted
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear) valid && !ready |=> valid);
  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      valid && !ready |=> $stable(data) && $stable(eol) && $stable(eof));
  a_eof_has_eol :
  assert property (@(posedge clk) disable iff (!rst_n || clear) valid && eof |-> eol);

  generate
    if (CHECK_DIMS != 0) begin : g_dims
      a_row_length :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          xfer |-> (eol == (col_reg == row_items - 1'b1)));
      a_frame_length :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          xfer && eol |-> (eof == (row_reg == rows - 1'b1)));
    end
  endgenerate

endmodule
