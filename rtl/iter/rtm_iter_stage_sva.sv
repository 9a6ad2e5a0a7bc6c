// Row hand-off checker of one Jacobi stage

module rtm_iter_stage_sva #(
    parameter integer DIM_W = 12
) (
    input wire             clk,
    input wire             rst_n,
    input wire             restart,
    input wire             en_reg,
    input wire [DIM_W-1:0] width,
    input wire [DIM_W-1:0] height,
    input wire             in_valid,
    input wire             in_eol,
    input wire             in_eof,
    input wire             out_valid,
    input wire             out_eol,
    input wire             out_eof,
    input wire [DIM_W-1:0] col_reg,
    input wire [DIM_W-1:0] row_reg
);

  // Check from the first reset edge on. A chain of a two-chain build takes
  // its reset from a flop of rtm_iter, which powers up at any level.
  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  wire unchecked = !rst_n || !reset_seen_reg;

  reg  [DIM_W-1:0] in_col_reg;
  reg  [DIM_W-1:0] in_row_reg;
  reg              in_all_reg;
  reg  [DIM_W-1:0] out_col_reg;
  reg  [DIM_W-1:0] out_row_reg;
  reg              out_done_reg;

  wire             in_xfer = en_reg & in_valid;
  wire             out_xfer = en_reg & out_valid;

  // Track the position of the next pixel in and out
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      in_col_reg   <= {DIM_W{1'b0}};
      in_row_reg   <= {DIM_W{1'b0}};
      in_all_reg   <= 1'b0;
      out_col_reg  <= {DIM_W{1'b0}};
      out_row_reg  <= {DIM_W{1'b0}};
      out_done_reg <= 1'b0;
    end else begin
      if (in_xfer) begin
        if (in_eol) begin
          in_col_reg <= {DIM_W{1'b0}};
          in_row_reg <= in_row_reg + 1'b1;
          in_all_reg <= in_eof;
        end else begin
          in_col_reg <= in_col_reg + 1'b1;
        end
      end
      if (out_xfer) begin
        if (out_eol) begin
          out_col_reg  <= {DIM_W{1'b0}};
          out_row_reg  <= out_row_reg + 1'b1;
          out_done_reg <= out_eof;
        end else begin
          out_col_reg <= out_col_reg + 1'b1;
        end
      end
    end
  end

  // Match the arrival count to the row and column fed in
  a_in_position :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      in_xfer |-> !in_all_reg && (col_reg == in_col_reg) && (row_reg == in_row_reg));

  a_in_row_length :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      in_xfer |-> (in_eol == (in_col_reg == width - 1'b1)));

  a_in_frame_length :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      in_xfer && in_eol |-> (in_eof == (in_row_reg == height - 1'b1)));

  // Check rows leave in order, each once
  a_out_row_length :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      out_xfer |-> (out_eol == (out_col_reg == width - 1'b1)));

  a_out_frame_length :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      out_xfer && out_eol |-> (out_eof == (out_row_reg == height - 1'b1)));

  a_out_once :
  assert property (@(posedge clk) disable iff (unchecked || restart) out_xfer |-> !out_done_reg);

  // Pixel (x, y) leaves only after (x+1, y+1) has entered, so a row leaves
  // after the row below it, and the last row after the whole frame
  a_out_after_below :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      out_xfer |-> in_all_reg || (in_row_reg > out_row_reg + 1'b1) ||
      ((in_row_reg == out_row_reg + 1'b1) && ({1'b0, in_col_reg} > {1'b0, out_col_reg} + 1'b1)));

  a_out_last_row :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      out_xfer && (out_row_reg == height - 1'b1) |-> in_all_reg);

endmodule

bind rtm_iter_stage rtm_iter_stage_sva #(
    .DIM_W(DIM_W)
) u_stage_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .restart  (restart),
    .en_reg   (en_reg),
    .width    (width),
    .height   (height),
    .in_valid (in_valid),
    .in_eol   (in_eol),
    .in_eof   (in_eof),
    .out_valid(out_valid),
    .out_eol  (out_eol),
    .out_eof  (out_eof),
    .col_reg  (col_reg),
    .row_reg  (row_reg)
);
