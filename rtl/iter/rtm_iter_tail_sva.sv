// Tail and FIFO checker of one solver chain

module rtm_iter_tail_sva #(
    parameter integer CHAIN_W = 960
) (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire        restart,
    input wire        start,
    input wire [11:0] cfg_width,
    input wire [11:0] cfg_core_lo,
    input wire [11:0] cfg_core_hi,
    input wire [11:0] core_lo_reg,
    input wire [11:0] core_hi_reg,
    input wire        in_pop,
    input wire        in_m_valid,
    input wire        out_s_ready,
    input wire        chain_push,
    input wire        tail_eol,
    input wire        tail_eof,
    input wire        tail_core,
    input wire        tail_core_last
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

  // Check the range fits the lines and holds its core
  a_range :
  assert property (@(posedge clk) disable iff (unchecked || clear)
      start |-> ({20'd0, cfg_width} <= CHAIN_W) && (cfg_core_lo <= cfg_core_hi) &&
      (cfg_core_hi < cfg_width));

  // Check FIFO fill
  a_in_underflow :
  assert property (@(posedge clk) disable iff (unchecked || clear) in_pop |-> in_m_valid);
  a_out_overflow :
  assert property (@(posedge clk) disable iff (unchecked || clear) chain_push |-> out_s_ready);

  // Count core records a row and match them with the core
  reg [11:0] core_count_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      core_count_reg <= 12'd0;
    end else if (chain_push) begin
      core_count_reg <= tail_eol ? 12'd0 : core_count_reg + {11'd0, tail_core};
    end
  end

  a_core_row_count :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      chain_push && tail_eol |-> core_count_reg + {11'd0, tail_core} ==
      core_hi_reg - core_lo_reg + 1'b1);
  a_last_core_before_eof :
  assert property (@(posedge clk) disable iff (unchecked || restart)
      chain_push && tail_eof |-> !tail_core || tail_core_last);

endmodule

bind rtm_iter_chain rtm_iter_tail_sva #(
    .CHAIN_W(CHAIN_W)
) u_tail_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .restart       (restart),
    .start         (start),
    .cfg_width     (cfg_width),
    .cfg_core_lo   (cfg_core_lo),
    .cfg_core_hi   (cfg_core_hi),
    .core_lo_reg   (core_lo_reg),
    .core_hi_reg   (core_hi_reg),
    .in_pop        (in_pop),
    .in_m_valid    (in_m_valid),
    .out_s_ready   (out_s_ready),
    .chain_push    (chain_push),
    .tail_eol      (tail_eol),
    .tail_eof      (tail_eof),
    .tail_core     (tail_core),
    .tail_core_last(tail_core_last)
);
