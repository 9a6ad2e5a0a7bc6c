// Gradient unit miter against a mutant copy

module rtm_grad_equiv_fv #(
    parameter integer LINE_W = 4,
    // Case of the induction step (below), 0 for every step
    parameter integer CASE   = 0
) (
    input wire         clk,
    input wire         rst_n,
    input wire         clear,
    input wire         pass_start,
    input wire [191:0] pcfg,
    input wire         s_luma_valid,
    input wire [ 47:0] s_luma_data,
    input wire         s_luma_eol,
    input wire         s_luma_eof,
    input wire         m_grad_ready
);

  // Match these to rtm_grad and rtm_grad_recip
  localparam integer RECIP_STAGES = 20;
  localparam integer FIFO_DEPTH = 2;

  // Depth of each part behind the pass settings, counted in stages before
  // its first one
  localparam integer T_DEPTH = 0;
  localparam integer V_DEPTH = 6;
  localparam integer H_DEPTH = 14;
  localparam integer R_DEPTH = 22;
  localparam integer SETTLED = R_DEPTH + RECIP_STAGES - 1;

  // Split the induction step by the cycles since the pass start of the state
  // that it leaves. Case 1 is the unit at rest, and case n > 1 covers the
  // cycles from case_first(n) to case_first(n + 1) - 1. A case must not
  // hold the step into the partial products of a multiplier, because the
  // solver proves those equal only when it can substitute their operands.
  localparam integer CASES = 10;

  function automatic integer case_first(input integer number);
    case (number)
      2: case_first = 0;
      3: case_first = T_DEPTH + 1;
      4: case_first = V_DEPTH + 3;
      5: case_first = H_DEPTH + 2;
      6: case_first = R_DEPTH - 1;
      7: case_first = R_DEPTH + 6;
      8: case_first = R_DEPTH + 10;
      9: case_first = R_DEPTH + 15;
      10: case_first = SETTLED;
      default: case_first = SETTLED + 1;
    endcase
  endfunction

  localparam integer CASE_LO = case_first(CASE);
  localparam integer CASE_HI = case_first(CASE + 1) - 1;

  generate
    if (CASE < 0 || CASE > CASES || (CASE > 1 && CASE_LO > CASE_HI)) begin : g_bad_case
      $error("rtm_grad_equiv_fv: no case %0d", CASE);
    end
  endgenerate

  // Start both copies in one reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  wire gold_luma_ready;
  wire gold_grad_valid;
  wire [63:0] gold_grad_data;
  wire gold_grad_eol;
  wire gold_grad_eof;

  rtm_grad #(
      .LINE_W(LINE_W)
  ) gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_luma_valid(s_luma_valid),
      .s_luma_ready(gold_luma_ready),
      .s_luma_data (s_luma_data),
      .s_luma_eol  (s_luma_eol),
      .s_luma_eof  (s_luma_eof),
      .m_grad_valid(gold_grad_valid),
      .m_grad_ready(m_grad_ready),
      .m_grad_data (gold_grad_data),
      .m_grad_eol  (gold_grad_eol),
      .m_grad_eof  (gold_grad_eof)
  );

  wire gate_luma_ready;
  wire gate_grad_valid;
  wire [63:0] gate_grad_data;
  wire gate_grad_eol;
  wire gate_grad_eof;

  rtm_grad_mutant #(
      .LINE_W(LINE_W)
  ) gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_luma_valid(s_luma_valid),
      .s_luma_ready(gate_luma_ready),
      .s_luma_data (s_luma_data),
      .s_luma_eol  (s_luma_eol),
      .s_luma_eof  (s_luma_eof),
      .m_grad_valid(gate_grad_valid),
      .m_grad_ready(m_grad_ready),
      .m_grad_data (gate_grad_data),
      .m_grad_eol  (gate_grad_eol),
      .m_grad_eof  (gate_grad_eof)
  );

  // Note the first pass start since a reset or clear. Before it, the pass
  // settings may differ between the copies, because a mutant may change
  // their reset values.
  reg primed_reg = 1'b0;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      primed_reg <= 1'b0;
    end else if (pass_start) begin
      primed_reg <= 1'b1;
    end
  end

  // Mark the depths that the values formed from the old settings have left.
  // Those values move one stage a cycle, because a stall needs a record at
  // the end of the reciprocal, which no pixel reaches before SETTLED. Depth d
  // is clean d cycles after the pass start, and every flag is a register of
  // its own, so that a case can set it to a constant.
  wire [SETTLED:0] clean;
  wire [SETTLED:0] clean_last;
  assign clean[0] = primed_reg;

  genvar index;
  generate
    for (index = 1; index <= SETTLED; index = index + 1) begin : g_clean
      reg flag_reg = 1'b0;
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          flag_reg <= 1'b0;
        end else begin
          flag_reg <= clean[index-1] || (index == SETTLED && flag_reg);
        end
      end
      assign clean[index] = flag_reg;
    end

    // Keep the flags of the state before each step
    for (index = 0; index <= SETTLED; index = index + 1) begin : g_clean_last
      reg flag_reg;
      always @(posedge clk) flag_reg <= clean[index];
      assign clean_last[index] = flag_reg;
    end
  endgenerate

`define RTM_TIE(name) (gold.name == gate.name)
`define RTM_TIE_COEF(mul) `RTM_TIE(mul.coef_reg)
`define RTM_TIE_PARTS(mul) (`RTM_TIE(mul.part0_reg) && `RTM_TIE(mul.part1_reg) && \
      `RTM_TIE(mul.part2_reg) && `RTM_TIE(mul.part3_reg))
`define RTM_TIE_SUMS(mul) (`RTM_TIE(mul.low_reg) && `RTM_TIE(mul.high_reg))
`define RTM_TIE_PRODUCT(mul) `RTM_TIE(mul.product_reg)

  // Tie the pass settings
  wire tie_settings = `RTM_TIE(tri_reg) && `RTM_TIE(p0_reg) && `RTM_TIE(p1_reg) &&
      `RTM_TIE(d1_reg) && `RTM_TIE(alpha2_reg) && `RTM_TIE(width_reg) && `RTM_TIE(height_reg);

  // Tie the control, the line buffers and the output FIFO
  wire tie_control = `RTM_TIE(start_reg) && `RTM_TIE(in_open_reg) && `RTM_TIE(in_x_reg) &&
      `RTM_TIE(in_y_reg) && `RTM_TIE(t_valid_reg) && `RTM_TIE(v_state_reg) &&
      `RTM_TIE(v_x_reg) && `RTM_TIE(v_y_reg) && `RTM_TIE(v_valid_reg) && `RTM_TIE(v_first_reg) &&
      `RTM_TIE(v_lrow_reg) && `RTM_TIE(v1_par_reg) && `RTM_TIE(v1_top_clamp_reg) &&
      `RTM_TIE(prev1_reg) && `RTM_TIE(prev2_reg) &&
      `RTM_TIE(pending_reg) && `RTM_TIE(pending_lrow_reg) && `RTM_TIE(h_valid_reg) &&
      `RTM_TIE(h_eol_reg) && `RTM_TIE(h_eof_reg) && `RTM_TIE(u_recip.valid_reg);

  wire tie_buffers = `RTM_TIE(u_buf0.rd_data) && `RTM_TIE(u_buf1.rd_data) &&
      `RTM_TIE(u_out_fifo.g_flops.wr_ptr_reg) && `RTM_TIE(u_out_fifo.g_flops.rd_ptr_reg) &&
      `RTM_TIE(u_out_fifo.g_flops.count_reg);

  wire [LINE_W-1:0] tie_lines;
  wire [FIFO_DEPTH-1:0] tie_fifo;

  generate
    for (index = 0; index < LINE_W; index = index + 1) begin : g_line
      assign tie_lines[index] = `RTM_TIE(u_buf0.g_array.mem[index]) &&
          `RTM_TIE(u_buf1.g_array.mem[index]);
    end
    for (index = 0; index < FIFO_DEPTH; index = index + 1) begin : g_fifo
      assign tie_fifo[index] = `RTM_TIE(u_out_fifo.g_flops.mem[index]);
    end
  endgenerate

  wire tie_fixed = tie_control && tie_buffers && (&tie_lines) && (&tie_fifo);

  // Tie the temporal filter by stage
  wire [6:1] tie_t;
  assign tie_t[1] = `RTM_TIE(t1_sum_reg) && `RTM_TIE(t1_diff_reg) && `RTM_TIE(t1_i0_reg) &&
      `RTM_TIE(t_avg_reg[1]) && `RTM_TIE(t_step_reg[1]) && `RTM_TIE_COEF(u_t_mul_a) &&
      `RTM_TIE_COEF(u_t_mul_b) && `RTM_TIE_COEF(u_t_mul_d);
  assign tie_t[2] = `RTM_TIE(t_avg_reg[2]) && `RTM_TIE(t_step_reg[2]) &&
      `RTM_TIE_PARTS(u_t_mul_a) && `RTM_TIE_PARTS(u_t_mul_b) && `RTM_TIE_PARTS(u_t_mul_d);
  assign tie_t[3] = `RTM_TIE(t_avg_reg[3]) && `RTM_TIE(t_step_reg[3]) &&
      `RTM_TIE_SUMS(u_t_mul_a) && `RTM_TIE_SUMS(u_t_mul_b) && `RTM_TIE_SUMS(u_t_mul_d);
  assign tie_t[4] = `RTM_TIE(t_avg_reg[4]) && `RTM_TIE(t_step_reg[4]) &&
      `RTM_TIE_PRODUCT(u_t_mul_a) && `RTM_TIE_PRODUCT(u_t_mul_b) &&
      `RTM_TIE_PRODUCT(u_t_mul_d);
  assign tie_t[5] = `RTM_TIE(t_avg_reg[5]) && `RTM_TIE(t_step_reg[5]) &&
      `RTM_TIE(t5_sum_reg) && `RTM_TIE(t5_diff_reg);
  assign tie_t[6] = `RTM_TIE(t6_a_reg) && `RTM_TIE(t6_t_reg);

  // Tie the vertical filter by stage
  wire [8:1] tie_v;
  assign tie_v[1] = `RTM_TIE(v1_cur_reg);
  assign tie_v[2] = `RTM_TIE(v2_top_reg) && `RTM_TIE(v2_mid_reg) && `RTM_TIE(v2_bot_reg);
  assign tie_v[3] = `RTM_TIE(v3_sum_a_reg) && `RTM_TIE(v3_diff_a_reg) &&
      `RTM_TIE(v3_sum_t_reg) && `RTM_TIE(v3_mid_a_reg) && `RTM_TIE(v3_mid_t_reg) &&
      `RTM_TIE_COEF(u_v_mul_pa) && `RTM_TIE_COEF(u_v_mul_ma) && `RTM_TIE_COEF(u_v_mul_da) &&
      `RTM_TIE_COEF(u_v_mul_pt) && `RTM_TIE_COEF(u_v_mul_mt);
  assign tie_v[4] = `RTM_TIE_PARTS(u_v_mul_pa) && `RTM_TIE_PARTS(u_v_mul_ma) &&
      `RTM_TIE_PARTS(u_v_mul_da) && `RTM_TIE_PARTS(u_v_mul_pt) && `RTM_TIE_PARTS(u_v_mul_mt);
  assign tie_v[5] = `RTM_TIE_SUMS(u_v_mul_pa) && `RTM_TIE_SUMS(u_v_mul_ma) &&
      `RTM_TIE_SUMS(u_v_mul_da) && `RTM_TIE_SUMS(u_v_mul_pt) && `RTM_TIE_SUMS(u_v_mul_mt);
  assign tie_v[6] = `RTM_TIE_PRODUCT(u_v_mul_pa) && `RTM_TIE_PRODUCT(u_v_mul_ma) &&
      `RTM_TIE_PRODUCT(u_v_mul_da) && `RTM_TIE_PRODUCT(u_v_mul_pt) &&
      `RTM_TIE_PRODUCT(u_v_mul_mt);
  assign tie_v[7] = `RTM_TIE(v7_pa_reg) && `RTM_TIE(v7_da_reg) && `RTM_TIE(v7_pt_reg);
  assign tie_v[8] = `RTM_TIE(v8_col_reg);

  // Add the last-column flags, which are formed from the width
  wire [8:1] tie_v_last = ~(gold.v_last_reg ^ gate.v_last_reg);

  // Tie the horizontal filter by stage
  wire [7:1] tie_h;
  assign tie_h[1] = `RTM_TIE(h1_left_reg) && `RTM_TIE(h1_mid_reg) && `RTM_TIE(h1_right_reg);
  assign tie_h[2] = `RTM_TIE(h2_diff_pa_reg) && `RTM_TIE(h2_sum_da_reg) &&
      `RTM_TIE(h2_mid_da_reg) && `RTM_TIE(h2_sum_pt_reg) && `RTM_TIE(h2_mid_pt_reg) &&
      `RTM_TIE_COEF(u_h_mul_ix) && `RTM_TIE_COEF(u_h_mul_iy) && `RTM_TIE_COEF(u_h_mul_my) &&
      `RTM_TIE_COEF(u_h_mul_it) && `RTM_TIE_COEF(u_h_mul_mt);
  assign tie_h[3] = `RTM_TIE_PARTS(u_h_mul_ix) && `RTM_TIE_PARTS(u_h_mul_iy) &&
      `RTM_TIE_PARTS(u_h_mul_my) && `RTM_TIE_PARTS(u_h_mul_it) && `RTM_TIE_PARTS(u_h_mul_mt);
  assign tie_h[4] = `RTM_TIE_SUMS(u_h_mul_ix) && `RTM_TIE_SUMS(u_h_mul_iy) &&
      `RTM_TIE_SUMS(u_h_mul_my) && `RTM_TIE_SUMS(u_h_mul_it) && `RTM_TIE_SUMS(u_h_mul_mt);
  assign tie_h[5] = `RTM_TIE_PRODUCT(u_h_mul_ix) && `RTM_TIE_PRODUCT(u_h_mul_iy) &&
      `RTM_TIE_PRODUCT(u_h_mul_my) && `RTM_TIE_PRODUCT(u_h_mul_it) &&
      `RTM_TIE_PRODUCT(u_h_mul_mt);
  assign tie_h[6] = `RTM_TIE(h6_ix_reg) && `RTM_TIE(h6_iy_reg) && `RTM_TIE(h6_it_reg);
  assign tie_h[7] = `RTM_TIE(h7_ix_reg) && `RTM_TIE(h7_iy_reg) && `RTM_TIE(h7_it_reg);

`define RTM_TIE_R(name) `RTM_TIE(u_recip.name)

  // Tie the reciprocal by stage, numbered from its squares at 0
  wire [RECIP_STAGES-1:0] tie_r;
  assign tie_r[0] = `RTM_TIE_R(sq_x_lo_reg) && `RTM_TIE_R(sq_x_mid_reg) &&
      `RTM_TIE_R(sq_x_hi_reg) && `RTM_TIE_R(sq_y_lo_reg) && `RTM_TIE_R(sq_y_mid_reg) &&
      `RTM_TIE_R(sq_y_hi_reg);
  assign tie_r[1] = `RTM_TIE_R(sq_lo_reg) && `RTM_TIE_R(sq_mid_reg) && `RTM_TIE_R(sq_hi_reg);
  assign tie_r[2] = `RTM_TIE_R(den_low_reg) && `RTM_TIE_R(den_high_reg);
  assign tie_r[3] = `RTM_TIE_R(den_reg);
  assign tie_r[4] = `RTM_TIE_R(den2_reg) && `RTM_TIE_R(k_reg) && `RTM_TIE_R(empty4_reg);
  assign tie_r[5] = `RTM_TIE_R(x5_reg) && `RTM_TIE_R(k5_reg) && `RTM_TIE_R(empty5_reg);
  assign tie_r[6] = `RTM_TIE_R(x6_reg) && `RTM_TIE_R(y0_reg) && `RTM_TIE_R(k6_reg) &&
      `RTM_TIE_R(empty6_reg) && `RTM_TIE_COEF(u_recip.u_xy_mul);
  assign tie_r[7] = `RTM_TIE_R(y0_pipe[7]) && `RTM_TIE_PARTS(u_recip.u_xy_mul);
  assign tie_r[8] = `RTM_TIE_R(y0_pipe[8]) && `RTM_TIE_SUMS(u_recip.u_xy_mul);
  assign tie_r[9] = `RTM_TIE_R(y0_pipe[9]) && `RTM_TIE_PRODUCT(u_recip.u_xy_mul);
  assign tie_r[10] = `RTM_TIE_R(e_reg) && `RTM_TIE_COEF(u_recip.u_y_mul);
  assign tie_r[11] = `RTM_TIE_PARTS(u_recip.u_y_mul);
  assign tie_r[12] = `RTM_TIE_SUMS(u_recip.u_y_mul);
  assign tie_r[13] = `RTM_TIE_PRODUCT(u_recip.u_y_mul);
  assign tie_r[14] = `RTM_TIE_R(m0_reg);
  assign tie_r[15] = `RTM_TIE_COEF(u_recip.u_over_mul) && `RTM_TIE_COEF(u_recip.u_under_mul);
  assign tie_r[16] = `RTM_TIE_PARTS(u_recip.u_over_mul) && `RTM_TIE_PARTS(u_recip.u_under_mul);
  assign tie_r[17] = `RTM_TIE_SUMS(u_recip.u_over_mul) && `RTM_TIE_SUMS(u_recip.u_under_mul);
  assign tie_r[18] = `RTM_TIE_PRODUCT(u_recip.u_over_mul) &&
      `RTM_TIE_PRODUCT(u_recip.u_under_mul);
  assign tie_r[19] = `RTM_TIE_R(r_reg);

  // Add the words that ride along the reciprocal
  wire [RECIP_STAGES-1:0] tie_carry;
  generate
    for (index = 0; index < RECIP_STAGES; index = index + 1) begin : g_carry
      wire x_word;
      wire k_word;
      wire m0_word;
      if (index >= 7 && index <= 14) begin : g_x
        assign x_word = `RTM_TIE_R(x_pipe[index]);
      end else begin : g_no_x
        assign x_word = 1'b1;
      end
      if (index >= 7 && index <= 18) begin : g_k
        assign k_word = `RTM_TIE_R(k_pipe[index]) && `RTM_TIE_R(empty_pipe[index]);
      end else begin : g_no_k
        assign k_word = 1'b1;
      end
      if (index >= 15 && index <= 18) begin : g_m0
        assign m0_word = `RTM_TIE_R(m0_pipe[index]) && `RTM_TIE_R(m0_less_pipe[index]) &&
            `RTM_TIE_R(m0_more_pipe[index]);
      end else begin : g_no_m0
        assign m0_word = 1'b1;
      end
      assign tie_carry[index] = `RTM_TIE_R(tag_reg[index]) && x_word && k_word && m0_word;
    end
  endgenerate

`undef RTM_TIE_R
`undef RTM_TIE_PRODUCT
`undef RTM_TIE_SUMS
`undef RTM_TIE_PARTS
`undef RTM_TIE_COEF
`undef RTM_TIE

  // A stage is tied once the values formed from the old settings have left
  // it. Before that it may hold such values, but never a pixel.
  wire [6:1] clean_t;
  wire [8:1] clean_v;
  wire [7:1] clean_h;
  wire [RECIP_STAGES-1:0] clean_r;
  generate
    for (index = 1; index <= 6; index = index + 1) begin : g_clean_t
      assign clean_t[index] = clean[T_DEPTH+index];
    end
    for (index = 1; index <= 8; index = index + 1) begin : g_clean_v
      assign clean_v[index] = clean[V_DEPTH+index];
    end
    for (index = 1; index <= 7; index = index + 1) begin : g_clean_h
      assign clean_h[index] = clean[H_DEPTH+index];
    end
    for (index = 0; index < RECIP_STAGES; index = index + 1) begin : g_clean_r
      assign clean_r[index] = clean[R_DEPTH+index];
    end
  endgenerate

  // Keep every pixel behind those values. A pixel reaches each stage one
  // cycle after the stage is clean.
  wire [5:0] front_t;
  wire [8:1] front_v;
  wire [7:1] front_h;
  wire [RECIP_STAGES-1:0] front_r;
  generate
    for (index = 0; index < 6; index = index + 1) begin : g_front_t
      assign front_t[index] = !gold.t_valid_reg[index] || clean[T_DEPTH+index+2];
    end
    for (index = 1; index <= 8; index = index + 1) begin : g_front_v
      assign front_v[index] = !gold.v_valid_reg[index] || clean[V_DEPTH+index+1];
    end
    for (index = 1; index <= 7; index = index + 1) begin : g_front_h
      assign front_h[index] = !gold.h_valid_reg[index] || clean[H_DEPTH+index+1];
    end
    for (index = 0; index < RECIP_STAGES; index = index + 1) begin : g_front_r
      localparam integer ARRIVAL = (R_DEPTH + index + 1 < SETTLED) ? R_DEPTH + index + 1 : SETTLED;
      assign front_r[index] = !gold.u_recip.valid_reg[index] || clean[ARRIVAL];
    end
  endgenerate

  wire front = (!gold.in_open_reg || clean[1]) && (gold.v_state_reg != 2'd1 || clean[1]) &&
      (gold.v_state_reg != 2'd2 || clean[V_DEPTH+2]) && (!gold.pending_reg || clean[H_DEPTH+2]) &&
      (&front_t) && (&front_v) && (&front_h) && (&front_r);

  // Keep the unit at rest before the first pass start, so that the loose
  // settings are never read
  wire rest = !gold.start_reg && !gold.in_open_reg && (gold.v_state_reg == 2'd0) &&
      !gold.pending_reg && (gold.t_valid_reg == 6'd0) && (gold.v_valid_reg == 8'd0) &&
      (gold.h_valid_reg == 7'd0) && (gold.u_recip.valid_reg == {RECIP_STAGES{1'b0}}) &&
      (gold.u_out_fifo.g_flops.count_reg == 2'd0);

  // Check only the steps that leave a state of this case, with every flag
  // outside the range of the case set to its constant
  generate
    for (index = 0; index <= SETTLED; index = index + 1) begin : g_case
      always @(*) begin
        if (CASE == 1 || (CASE > 1 && index > CASE_HI)) begin
          assume (!clean_last[index]);
        end else if (CASE > 1 && index <= CASE_LO) begin
          assume (clean_last[index]);
        end
      end
    end
  endgenerate

  // Start both copies in the same state
  always @(*) begin
    if (!past_valid_reg) begin
      assume (tie_fixed && tie_settings && (&tie_t) && (&tie_v) && (&tie_v_last) && (&tie_h) &&
              (&tie_r) && (&tie_carry));
    end
  end

  // Check the tie, which is the induction invariant. The ties hold from the
  // first step, so they are asserted without a guard, which gives the solver
  // their equalities unconditionally in the induction step.
  always @(*) begin
    a_tie_fixed : assert (tie_fixed);
    a_clean : assert (&(~clean[SETTLED:1] | clean[SETTLED-1:0]));
    a_tie_settings : assert (!primed_reg || tie_settings);
    if (past_valid_reg) begin
      a_rest : assert (primed_reg || rest);
      a_front : assert (front);
    end
  end

  // Check the stages one assertion each, so that the solver splits the
  // ties of a clean stage into plain equalities
  generate
    for (index = 1; index <= 6; index = index + 1) begin : g_check_t
      always @(*) a_tie : assert (!clean_t[index] || tie_t[index]);
    end
    for (index = 1; index <= 8; index = index + 1) begin : g_check_v
      always @(*) a_tie : assert (!clean_v[index] || (tie_v[index] && tie_v_last[index]));
    end
    for (index = 1; index <= 7; index = index + 1) begin : g_check_h
      always @(*) a_tie : assert (!clean_h[index] || tie_h[index]);
    end
    for (index = 0; index < RECIP_STAGES; index = index + 1) begin : g_check_r
      always @(*) a_tie : assert (!clean_r[index] || (tie_r[index] && tie_carry[index]));
    end
  endgenerate

  // Check every output
  always @(*) begin
    if (past_valid_reg) begin
      a_luma_ready : assert (gold_luma_ready == gate_luma_ready);
      a_grad_valid : assert (gold_grad_valid == gate_grad_valid);
      a_grad_data : assert (gold_grad_data == gate_grad_data);
      a_grad_flags : assert (gold_grad_eol == gate_grad_eol && gold_grad_eof == gate_grad_eof);
    end
  end

  // Show a record leaving after the settings of the copies differed
  reg loose_seen_reg = 1'b0;
  always @(posedge clk) begin
    if (!tie_settings) begin
      loose_seen_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (past_valid_reg) begin
      c_loose : cover (!tie_settings);
      c_record : cover (loose_seen_reg && gold_grad_valid && m_grad_ready);
    end
  end

endmodule
