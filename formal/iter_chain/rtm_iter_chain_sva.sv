// Row hand-off checker between chained Jacobi stages

module rtm_iter_chain_sva #(
    parameter integer STAGES  = 32,
    parameter integer CHAIN_W = 960,
    parameter integer MAX_LAG = 20
) (
    // A one-stage chain has no hand-off to check, and the chain head and
    // tail are not handed between stages
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                    clk,
    input wire                    rst_n,
    input wire                    restart,
    input wire                    advance_reg,
    input wire [        STAGES:0] chain_valid,
    input wire [        STAGES:0] chain_eof,
    input wire [32*(STAGES+1)-1:0] chain_data,
    input wire [  32*STAGES-1:0] chain_centre
    /* verilator lint_on UNUSEDSIGNAL */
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

  /* verilator lint_off UNUSEDSIGNAL */
  wire unchecked = !rst_n || !reset_seen_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Two rows and a stage pipeline can be in flight between two stages
  localparam integer QUEUE_D = 2 * CHAIN_W + 2 * MAX_LAG + 4;

  genvar k;
  generate
    for (k = 0; k + 1 < STAGES; k = k + 1) begin : g_pair
      wire hand_xfer = advance_reg & chain_valid[k+1];
      wire out_xfer = advance_reg & chain_valid[k+2];
      wire [31:0] hand_data = chain_data[32*(k+1)+:32];
      wire [31:0] out_centre = chain_centre[32*(k+1)+:32];

      // Queue the pixels stage k hands to stage k + 1
      reg [31:0] queue[0:QUEUE_D-1];
      integer head;
      integer held;
      reg hand_all;
      reg out_done;

      // Keep the head word a signal of its own, so that the assertion samples
      // one word. Verilator folds a plain wire into the property and then
      // copies the whole queue every time step.
      wire [31:0] head_word /* verilator public_flat_rd */ = queue[head];

      always @(posedge clk) begin
        if (!rst_n || restart) begin
          head     <= 0;
          held     <= 0;
          hand_all <= 1'b0;
          out_done <= 1'b0;
        end else begin
          if (hand_xfer) begin
            queue[(head+held)%QUEUE_D] <= hand_data;
            if (chain_eof[k+1]) begin
              hand_all <= 1'b1;
            end
          end
          if (out_xfer) begin
            head <= (head + 1) % QUEUE_D;
            if (chain_eof[k+2]) begin
              out_done <= 1'b1;
            end
          end
          held <= held + (hand_xfer ? 1 : 0) - (out_xfer ? 1 : 0);
        end
      end

      // Check stage k + 1 centres each pixel on what stage k handed over for
      // it in this pass, once each and in order
      a_hand_known :
      assert property (@(posedge clk) disable iff (unchecked || restart) out_xfer |-> held > 0);
      a_hand_centre :
      assert property (@(posedge clk) disable iff (unchecked || restart)
          out_xfer |-> out_centre == head_word);
      a_hand_once :
      assert property (@(posedge clk) disable iff (unchecked || restart) hand_xfer |-> !hand_all);
      a_out_once :
      assert property (@(posedge clk) disable iff (unchecked || restart) out_xfer |-> !out_done);
    end
  endgenerate

endmodule

bind rtm_iter_chain rtm_iter_chain_sva #(
    .STAGES (STAGES),
    .CHAIN_W(CHAIN_W),
    .MAX_LAG(STAGE_LAT)
) u_chain_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .restart     (restart),
    .advance_reg (advance_reg),
    .chain_valid (chain_valid),
    .chain_eof   (chain_eof),
    .chain_data  (chain_data),
    .chain_centre(chain_centre)
);
