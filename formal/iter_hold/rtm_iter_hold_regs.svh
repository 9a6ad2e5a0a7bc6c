// Registers held by the chain enable

// List every register of rtm_iter_stage but en_reg. The hold proof fails on
// a register that is missing here.
`define RTM_ITER_STAGE_HELD { \
    col_reg, row_reg, run_reg, \
    arrival_tag_reg, arrival_emit_reg, arrival_first_reg, arrival_last_reg, \
    arrival_top_reg, arrival_bottom_reg, arrival_addr_reg, arrival_data_reg, \
    col0_reg, col1_reg, left_reg, right_reg, \
    col0_emit_reg, col1_emit_reg, col0_first_reg, col0_last_reg, col1_last_reg, \
    col0_bottom_reg, col1_bottom_reg, \
    valid_pipe, eol_pipe, eof_pipe, \
    centre_pipe[3], centre_pipe[4], centre_pipe[5], centre_pipe[6], centre_pipe[7], \
    centre_pipe[8], centre_pipe[9], centre_pipe[10], centre_pipe[11], centre_pipe[12], \
    centre_pipe[13], centre_pipe[14], centre_pipe[15], centre_pipe[16], centre_pipe[17], \
    centre_pipe[18], centre_pipe[19], centre_pipe[20], \
    avg_pipe[7], avg_pipe[8], avg_pipe[9], avg_pipe[10], avg_pipe[11], avg_pipe[12], \
    avg_pipe[13], avg_pipe[14], avg_pipe[15], avg_pipe[16], avg_pipe[17], avg_pipe[18], \
    avg_pipe[19], \
    g_pipe[7], g_pipe[8], g_pipe[9], g_pipe[10], g_pipe[11], g_pipe[12], g_pipe[13], \
    g_pipe[14], g_pipe[15], g_pipe[16], g_pipe[17], g_pipe[18], g_pipe[19], g_pipe[20], \
    vertical_u_reg, horizontal_u_reg, diag_top_u_reg, diag_bottom_u_reg, \
    vertical_v_reg, horizontal_v_reg, diag_top_v_reg, diag_bottom_v_reg, \
    cardinal_u_reg, diagonal_u_reg, cardinal_v_reg, diagonal_v_reg, \
    sum8_u_reg, sum8_v_reg, \
    avg_lo_u_reg, avg_hi_u_reg, avg_lo_v_reg, avg_hi_v_reg, \
    product_lo_u_reg, product_hi_u_reg, product_lo_v_reg, product_hi_v_reg, \
    product_u_reg, product_v_reg, product_sum_reg, s_reg, \
    pm_lo_reg, pm_mid_reg, pm_hi_reg, pm_low_reg, pm_top_reg, pm_reg, \
    shifted_reg, t_reg, \
    correction_lo_u_reg, correction_mid_u_reg, correction_hi_u_reg, \
    correction_lo_v_reg, correction_mid_v_reg, correction_hi_v_reg, \
    correction_low_u_reg, correction_low_v_reg, correction_top_u_reg, correction_top_v_reg, \
    correction_u_reg, correction_v_reg, out_data_reg}

`define RTM_ITER_STAGE_OUTPUTS {out_valid, out_eol, out_eof, out_data, out_centre, out_g}

// List the registers of rtm_iter_chain that only a start, a restart, a clear,
// a reset or the enable may change. The hold proof names the others in its
// script.
`define RTM_ITER_HELD { \
    mode_reg, width_reg, height_reg, lag_reg, \
    core_lo_reg, core_hi_reg, head_col_reg, head_row_reg, tail_col_reg, tail_row_reg, \
    lead_valid, lead_eol, lead_eof, \
    lead_data[0], lead_data[1], lead_data[2], lead_data[3], lead_data[4], lead_data[5], \
    lead_data[6], lead_data[7], lead_data[8], lead_data[9], lead_data[10], lead_data[11], \
    lead_data[12], lead_data[13], head_g_reg}

// List the registers of the gradient delay buffer, in the scope of rtm_iter_chain
`define RTM_ITER_DELAY_HELD { \
    u_delay.rd_addr_reg, u_delay.hold_addr_reg, u_delay.wr_addr_reg, \
    u_delay.primed_reg, u_delay.word_reg}
