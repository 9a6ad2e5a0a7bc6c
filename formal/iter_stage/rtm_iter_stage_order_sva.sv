// Jacobi stage order and flush checker

module rtm_iter_stage_order_sva #(
    parameter integer LINE_W  = 960,
    parameter integer DIM_W   = 12,
    parameter integer MAX_LAG = 16
) (
    input wire             clk,
    input wire             rst_n,
    input wire             restart,
    input wire             en_reg,
    input wire [DIM_W-1:0] width,
    input wire             in_valid,
    input wire             in_eof,
    input wire [     31:0] in_data,
    input wire             out_valid,
    input wire             out_eof,
    input wire [     31:0] out_centre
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

  // Two rows and the stage pipeline can be in flight
  localparam integer QUEUE_D = 2 * LINE_W + 2 * MAX_LAG + 4;

  wire in_xfer = en_reg & in_valid;
  wire out_xfer = en_reg & out_valid;

  // Queue the pixels in arrival order
  reg [31:0] queue[0:QUEUE_D-1];
  integer head;
  integer held;
  integer flush;
  reg in_all;
  reg out_done;

  // Keep the head word a signal of its own, so that the assertion samples
  // one word. Verilator folds a plain wire into the property and then copies
  // the whole queue every time step.
  wire [31:0] head_word /* verilator public_flat_rd */ = queue[head];

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      head     <= 0;
      held     <= 0;
      flush    <= 0;
      in_all   <= 1'b0;
      out_done <= 1'b0;
    end else begin
      if (in_xfer) begin
        queue[(head+held)%QUEUE_D] <= in_data;
        if (in_eof) begin
          in_all <= 1'b1;
        end
      end
      if (out_xfer) begin
        head <= (head + 1) % QUEUE_D;
        if (out_eof) begin
          out_done <= 1'b1;
        end
      end
      held <= held + (in_xfer ? 1 : 0) - (out_xfer ? 1 : 0);
      if (in_all && en_reg) begin
        flush <= flush + 1;
      end
    end
  end

  // Check each pixel leaves once, in raster order, as its own window centre
  a_out_known :
  assert property (@(posedge clk) disable iff (unchecked || restart) out_xfer |-> held > 0);
  a_centre_order :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      out_xfer |-> out_centre == head_word);

  // Check the frame has left a bounded number of flush enables after its end
  a_flushed :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      flush > {{(32 - DIM_W) {1'b0}}, width} + 1 + MAX_LAG |-> out_done);

endmodule

// Bound the flush by the stage's own pipeline depth
bind rtm_iter_stage rtm_iter_stage_order_sva #(
    .LINE_W (LINE_W),
    .DIM_W  (DIM_W),
    .MAX_LAG(STEP_OUT)
) u_stage_order_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .restart   (restart),
    .en_reg    (en_reg),
    .width     (width),
    .in_valid  (in_valid),
    .in_eof    (in_eof),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_eof   (out_eof),
    .out_centre(out_centre)
);
