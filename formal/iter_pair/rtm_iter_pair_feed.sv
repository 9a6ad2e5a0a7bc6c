// Chain feed checker of the solver pair

module rtm_iter_pair_feed #(
    parameter integer DIM_W = 12
) (
    input wire             clk,
    input wire             rst0_n,
    input wire             restart0,
    input wire             rst1_n,
    input wire             restart1,
    input wire [DIM_W-1:0] begin1,
    input wire             c0_pop,
    input wire [DIM_W-1:0] c0_col,
    input wire [DIM_W-1:0] c0_row,
    input wire [     95:0] c0_data,
    input wire             c1_pop,
    input wire [DIM_W-1:0] c1_col,
    input wire [DIM_W-1:0] c1_row,
    input wire [     95:0] c1_data
);

  // Match the place code of the harness
  function automatic [7:0] place;
    input [DIM_W-1:0] col;
    input [DIM_W-1:0] row;
    begin
      place = {row[3:0], col[3:0]};
    end
  endfunction

  wire [DIM_W-1:0] c1_frame_col = c1_col + begin1;

  // Check each chain takes the du and gradient of its own frame column as
  // its first stage reaches each place of its range
  always @(*) begin
    if (rst0_n && !restart0 && c0_pop) begin
      a_feed0_du : assert (c0_data[7:0] == place(c0_col, c0_row));
      a_feed0_grad : assert (c0_data[39:32] == place(c0_col, c0_row));
    end
    if (rst1_n && !restart1 && c1_pop) begin
      a_feed1_du : assert (c1_data[7:0] == place(c1_frame_col, c1_row));
      a_feed1_grad : assert (c1_data[39:32] == place(c1_frame_col, c1_row));
    end
  end

endmodule

// Follow each chain's own reset and restart, which lag the unit's by a clock
bind rtm_iter rtm_iter_pair_feed #(
    .DIM_W(DIM_W)
) u_pair_feed (
    .clk     (clk),
    .rst0_n  (rst_n & u_chain0.rst_n),
    .restart0(u_chain0.restart),
    .rst1_n  (rst_n & g_two.u_chain1.rst_n),
    .restart1(g_two.u_chain1.restart),
    .begin1  (g_two.begin1_reg),
    .c0_pop  (u_chain0.in_pop),
    .c0_col  (u_chain0.head_col_reg),
    .c0_row  (u_chain0.head_row_reg),
    .c0_data (u_chain0.in_m_data),
    .c1_pop  (g_two.u_chain1.in_pop),
    .c1_col  (g_two.u_chain1.head_col_reg),
    .c1_row  (g_two.u_chain1.head_row_reg),
    .c1_data (g_two.u_chain1.in_m_data)
);
