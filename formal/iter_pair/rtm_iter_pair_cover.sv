// Divider and joiner covers of the solver pair

module rtm_iter_pair_cover #(
    parameter integer CNT_W = 4,
    parameter integer FILL  = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             join_reg,
    input wire             join_sel_reg,
    input wire             c1_m_valid,
    input wire             c0_push,
    input wire [CNT_W-1:0] c0_count,
    input wire             take,
    input wire             to0_first,
    input wire             to0_second,
    input wire             to1_first,
    input wire             two
);

  // Show the joiner waiting on chain 1 while chain 0 queues more records
  // than the one-chain output FIFO holds
  wire join_wait = join_reg && join_sel_reg && !c1_m_valid;

  always @(*) begin
    if (rst_n) begin
      c_join_wait_fill : cover (join_wait && c0_push && c0_count >= FILL);
    end
  end

  // Show the divider writing a halo pixel into both chains, alone and as
  // both pixels of a pair
  always @(*) begin
    if (rst_n) begin
      c_halo_one : cover (take && to0_first && to1_first && !two);
      c_halo_two : cover (take && to0_second && to1_first && two);
    end
  end

endmodule

bind rtm_iter rtm_iter_pair_cover #(
    .CNT_W($clog2(ROW_DEPTH + 1)),
    .FILL (OUT_DEPTH + 1)
) u_pair_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .join_reg    (join_reg),
    .join_sel_reg(join_sel_reg),
    .c1_m_valid  (c1_m_valid),
    .c0_push     (u_chain0.u_out_fifo.s_valid & u_chain0.u_out_fifo.s_ready),
    .c0_count    (u_chain0.u_out_fifo.count),
    .take        (take),
    .to0_first   (g_two.to0_first),
    .to0_second  (g_two.to0_second),
    .to1_first   (g_two.to1_first),
    .two         (two)
);
