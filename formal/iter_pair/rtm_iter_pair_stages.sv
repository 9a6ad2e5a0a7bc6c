// Stage stream checkers of both chains of the solver pair

// The route tasks set RTM_FV_ROUTE to check the place codes, and the start
// tasks RTM_FV_START to check only what the chain proof of the feed assumes
`ifndef RTM_FV_ROUTE
`define RTM_FV_ROUTE 0
`endif
`ifdef RTM_FV_START
`define RTM_FV_STREAMS 0
`else
`define RTM_FV_STREAMS 1
`endif

// A two-chain build gives each chain its reset and restart one clock after
// the unit, from flops that power up at any level, so the checks follow the
// chain's own pins once the unit has been reset

bind rtm_iter rtm_iter_feed_check #(
    .STAGES (STAGES),
    .DIM_W  (DIM_W),
    .STREAMS(`RTM_FV_STREAMS),
    .OUTPUTS(1),
    .ROUTE  (`RTM_FV_ROUTE),
    .LINE_W (CHAIN_W)
) u_stages0 (
    .clk         (clk),
    .rst_n       (rst_n & u_chain0.rst_n),
    .restart     (u_chain0.restart),
    .advance_reg (u_chain0.advance_reg),
    .advance_next(u_chain0.advance_next),
    .start       (u_chain0.start),
    .cfg_width   (u_chain0.cfg_width),
    .cfg_height  (u_chain0.cfg_height),
    .width       (u_chain0.width_reg),
    .height      (u_chain0.height_reg),
    .first_col   ({DIM_W{1'b0}}),
    .chain_valid (u_chain0.chain_valid),
    .chain_eol   (u_chain0.chain_eol),
    .chain_eof   (u_chain0.chain_eof),
    .first_data  (u_chain0.chain_data[7:0]),
    .first_centre(u_chain0.chain_centre[7:0])
);

bind rtm_iter rtm_iter_feed_check #(
    .STAGES (STAGES),
    .DIM_W  (DIM_W),
    .STREAMS(`RTM_FV_STREAMS),
    .OUTPUTS(1),
    .ROUTE  (`RTM_FV_ROUTE),
    .LINE_W (CHAIN_W)
) u_stages1 (
    .clk         (clk),
    .rst_n       (rst_n & g_two.u_chain1.rst_n),
    .restart     (g_two.u_chain1.restart),
    .advance_reg (g_two.u_chain1.advance_reg),
    .advance_next(g_two.u_chain1.advance_next),
    .start       (g_two.u_chain1.start),
    .cfg_width   (g_two.u_chain1.cfg_width),
    .cfg_height  (g_two.u_chain1.cfg_height),
    .width       (g_two.u_chain1.width_reg),
    .height      (g_two.u_chain1.height_reg),
    .first_col   (g_two.begin1_reg),
    .chain_valid (g_two.u_chain1.chain_valid),
    .chain_eol   (g_two.u_chain1.chain_eol),
    .chain_eof   (g_two.u_chain1.chain_eof),
    .first_data  (g_two.u_chain1.chain_data[7:0]),
    .first_centre(g_two.u_chain1.chain_centre[7:0])
);
