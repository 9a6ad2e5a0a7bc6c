// Solver chain miter against a mutant copy

module rtm_iter_equiv_fv #(
    parameter integer STAGES  = 1,
    parameter integer CHAIN_W = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire        restart,
    input wire        start,
    input wire [11:0] cfg_width,
    input wire [11:0] cfg_height,
    input wire [11:0] cfg_core_lo,
    input wire [11:0] cfg_core_hi,
    input wire        s_valid,
    input wire [95:0] s_data,
    input wire        m_ready
);

  // Match these to rtm_iter_chain
  localparam integer STAGE_LAT = 20;
  localparam integer LEAD = STAGE_LAT - 7;
  localparam integer DELAY_DEPTH = CHAIN_W + 1 + STAGE_LAT;
  localparam integer DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam integer FIFO_DEPTH = 4;

  // Match these to rtm_iter_stage
  localparam integer STEP_A1 = 3;
  localparam integer STEP_M2 = 7;
  localparam integer STEP_OUT = 20;

  // Start both copies in one reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Drive the chain as rtm_iter does: a clear always restarts it, and it
  // starts with a restart or after one that no start has followed yet, on a
  // range within its lines
  reg restarted_reg;
  reg fresh_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      restarted_reg <= 1'b0;
      fresh_reg     <= 1'b0;
    end else begin
      if (restart) begin
        restarted_reg <= 1'b1;
      end
      fresh_reg <= (restart || fresh_reg) && !start;
    end
  end

  always @(*) begin
    if (clear) assume (restart);
    if (start) assume ((restart || fresh_reg) && cfg_width <= CHAIN_W);
  end

  wire gold_s_ready;
  wire gold_m_valid;
  wire [95:0] gold_m_data;
  wire gold_m_eol;
  wire gold_m_eof;
  wire [47:0] gold_acc_sum;
  wire gold_acc_valid;
  wire gold_busy;

  rtm_iter_chain #(
      .STAGES   (STAGES),
      .CHAIN_W  (CHAIN_W),
      .IN_DEPTH (FIFO_DEPTH),
      .OUT_DEPTH(FIFO_DEPTH)
  ) gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .restart    (restart),
      .start      (start),
      .cfg_width  (cfg_width),
      .cfg_height (cfg_height),
      .cfg_core_lo(cfg_core_lo),
      .cfg_core_hi(cfg_core_hi),
      .s_valid    (s_valid),
      .s_ready    (gold_s_ready),
      .s_data     (s_data),
      .m_valid    (gold_m_valid),
      .m_ready    (m_ready),
      .m_data     (gold_m_data),
      .m_eol      (gold_m_eol),
      .m_eof      (gold_m_eof),
      .acc_sum    (gold_acc_sum),
      .acc_valid  (gold_acc_valid),
      .busy       (gold_busy)
  );

  wire gate_s_ready;
  wire gate_m_valid;
  wire [95:0] gate_m_data;
  wire gate_m_eol;
  wire gate_m_eof;
  wire [47:0] gate_acc_sum;
  wire gate_acc_valid;
  wire gate_busy;

  rtm_iter_chain_mutant #(
      .STAGES   (STAGES),
      .CHAIN_W  (CHAIN_W),
      .IN_DEPTH (FIFO_DEPTH),
      .OUT_DEPTH(FIFO_DEPTH)
  ) gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .restart    (restart),
      .start      (start),
      .cfg_width  (cfg_width),
      .cfg_height (cfg_height),
      .cfg_core_lo(cfg_core_lo),
      .cfg_core_hi(cfg_core_hi),
      .s_valid    (s_valid),
      .s_ready    (gate_s_ready),
      .s_data     (s_data),
      .m_valid    (gate_m_valid),
      .m_ready    (m_ready),
      .m_data     (gate_m_data),
      .m_eol      (gate_m_eol),
      .m_eof      (gate_m_eof),
      .acc_sum    (gate_acc_sum),
      .acc_valid  (gate_acc_valid),
      .busy       (gate_busy)
  );

  // Note the first start since reset. Before it the range, and before the
  // first restart the head counters, may differ between the copies, because
  // the mutants drop their reset.
  reg primed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      primed_reg <= 1'b0;
    end else if (start) begin
      primed_reg <= 1'b1;
    end
  end

`define RTM_TIE(name) (gold.name == gate.name)

  // Tie the registers that the mutants touch
  wire tie_loose = `RTM_TIE(width_reg) && `RTM_TIE(height_reg) && `RTM_TIE(lag_reg) &&
      `RTM_TIE(core_lo_reg) && `RTM_TIE(core_hi_reg);
  wire tie_head = `RTM_TIE(head_col_reg) && `RTM_TIE(head_row_reg);

  // Tie the chain control and the accumulator
  wire tie_control = `RTM_TIE(mode_reg) && `RTM_TIE(advance_reg) && `RTM_TIE(tail_col_reg) &&
      `RTM_TIE(tail_row_reg) && `RTM_TIE(lead_valid) && `RTM_TIE(lead_eol) &&
      `RTM_TIE(lead_eof) && `RTM_TIE(head_g_reg) && `RTM_TIE(acc1_valid_reg) &&
      `RTM_TIE(acc1_last_reg) && `RTM_TIE(diff_u_reg) && `RTM_TIE(diff_v_reg) &&
      `RTM_TIE(neg_u_reg) && `RTM_TIE(neg_v_reg) && `RTM_TIE(acc2_valid_reg) &&
      `RTM_TIE(acc2_last_reg) && `RTM_TIE(pair_reg) && `RTM_TIE(acc3_last_reg) &&
      `RTM_TIE(acc_lo_reg) && `RTM_TIE(acc_carry_reg) && `RTM_TIE(acc_hi_reg) &&
      `RTM_TIE(acc_valid_reg);

  // Tie the FIFOs and the gradient delay buffer
  wire tie_buffers = `RTM_TIE(u_in_fifo.g_flops.wr_ptr_reg) &&
      `RTM_TIE(u_in_fifo.g_flops.rd_ptr_reg) && `RTM_TIE(u_in_fifo.g_flops.count_reg) &&
      `RTM_TIE(u_out_fifo.g_flops.wr_ptr_reg) && `RTM_TIE(u_out_fifo.g_flops.rd_ptr_reg) &&
      `RTM_TIE(u_out_fifo.g_flops.count_reg) && `RTM_TIE(u_delay.rd_addr_reg) &&
      `RTM_TIE(u_delay.hold_addr_reg) && `RTM_TIE(u_delay.wr_addr_reg) &&
      `RTM_TIE(u_delay.primed_reg) && `RTM_TIE(u_delay.word_reg) &&
      `RTM_TIE(u_delay.u_ram.rd_data);

  wire [LEAD:0] tie_lead;
  wire [FIFO_DEPTH-1:0] tie_fifo;
  wire [DELAY_DEPTH-1:0] tie_delay;

  genvar index;
  generate
    for (index = 0; index <= LEAD; index = index + 1) begin : g_lead
      assign tie_lead[index] = `RTM_TIE(lead_data[index]);
    end
    for (index = 0; index < FIFO_DEPTH; index = index + 1) begin : g_fifo
      assign tie_fifo[index] = `RTM_TIE(u_in_fifo.g_flops.mem[index]) &&
          `RTM_TIE(u_out_fifo.g_flops.mem[index]);
    end
    for (index = 0; index < DELAY_DEPTH; index = index + 1) begin : g_delay
      assign tie_delay[index] = `RTM_TIE(u_delay.u_ram.g_array.mem[index]);
    end
  endgenerate

  // Tie every register of every stage
  wire [STAGES-1:0] tie_stages;
  wire [STAGES-1:0] idle_stages;
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage_tie
`define RTM_TIE_STAGE(name) `RTM_TIE(g_stage[stage].u_stage.name)
      wire control = `RTM_TIE_STAGE(en_reg) && `RTM_TIE_STAGE(col_reg) &&
          `RTM_TIE_STAGE(row_reg) && `RTM_TIE_STAGE(run_reg) &&
          `RTM_TIE_STAGE(arrival_tag_reg) && `RTM_TIE_STAGE(arrival_emit_reg) &&
          `RTM_TIE_STAGE(arrival_first_reg) && `RTM_TIE_STAGE(arrival_last_reg) &&
          `RTM_TIE_STAGE(arrival_top_reg) && `RTM_TIE_STAGE(arrival_bottom_reg) &&
          `RTM_TIE_STAGE(arrival_addr_reg) && `RTM_TIE_STAGE(arrival_data_reg) &&
          `RTM_TIE_STAGE(u_lines.rd_data) && `RTM_TIE_STAGE(col0_emit_reg) &&
          `RTM_TIE_STAGE(col1_emit_reg) && `RTM_TIE_STAGE(col0_first_reg) &&
          `RTM_TIE_STAGE(col0_last_reg) && `RTM_TIE_STAGE(col1_last_reg) &&
          `RTM_TIE_STAGE(col0_bottom_reg) && `RTM_TIE_STAGE(col1_bottom_reg) &&
          `RTM_TIE_STAGE(valid_pipe) && `RTM_TIE_STAGE(eol_pipe) && `RTM_TIE_STAGE(eof_pipe);
      wire datapath = `RTM_TIE_STAGE(col0_reg) && `RTM_TIE_STAGE(col1_reg) &&
          `RTM_TIE_STAGE(left_reg) && `RTM_TIE_STAGE(right_reg) &&
          `RTM_TIE_STAGE(vertical_u_reg) &&
          `RTM_TIE_STAGE(horizontal_u_reg) && `RTM_TIE_STAGE(diag_top_u_reg) &&
          `RTM_TIE_STAGE(diag_bottom_u_reg) && `RTM_TIE_STAGE(vertical_v_reg) &&
          `RTM_TIE_STAGE(horizontal_v_reg) && `RTM_TIE_STAGE(diag_top_v_reg) &&
          `RTM_TIE_STAGE(diag_bottom_v_reg) && `RTM_TIE_STAGE(cardinal_u_reg) &&
          `RTM_TIE_STAGE(diagonal_u_reg) && `RTM_TIE_STAGE(cardinal_v_reg) &&
          `RTM_TIE_STAGE(diagonal_v_reg) && `RTM_TIE_STAGE(sum8_u_reg) &&
          `RTM_TIE_STAGE(sum8_v_reg) && `RTM_TIE_STAGE(avg_lo_u_reg) &&
          `RTM_TIE_STAGE(avg_hi_u_reg) && `RTM_TIE_STAGE(avg_lo_v_reg) &&
          `RTM_TIE_STAGE(avg_hi_v_reg) && `RTM_TIE_STAGE(product_lo_u_reg) &&
          `RTM_TIE_STAGE(product_hi_u_reg) && `RTM_TIE_STAGE(product_lo_v_reg) &&
          `RTM_TIE_STAGE(product_hi_v_reg) && `RTM_TIE_STAGE(product_u_reg) &&
          `RTM_TIE_STAGE(product_v_reg) && `RTM_TIE_STAGE(product_sum_reg) &&
          `RTM_TIE_STAGE(s_reg) && `RTM_TIE_STAGE(pm_lo_reg) && `RTM_TIE_STAGE(pm_mid_reg) &&
          `RTM_TIE_STAGE(pm_hi_reg) && `RTM_TIE_STAGE(pm_low_reg) &&
          `RTM_TIE_STAGE(pm_top_reg) && `RTM_TIE_STAGE(pm_reg) &&
          `RTM_TIE_STAGE(shifted_reg) && `RTM_TIE_STAGE(t_reg) &&
          `RTM_TIE_STAGE(correction_lo_u_reg) && `RTM_TIE_STAGE(correction_mid_u_reg) &&
          `RTM_TIE_STAGE(correction_hi_u_reg) && `RTM_TIE_STAGE(correction_lo_v_reg) &&
          `RTM_TIE_STAGE(correction_mid_v_reg) && `RTM_TIE_STAGE(correction_hi_v_reg) &&
          `RTM_TIE_STAGE(correction_low_u_reg) && `RTM_TIE_STAGE(correction_low_v_reg) &&
          `RTM_TIE_STAGE(correction_top_u_reg) && `RTM_TIE_STAGE(correction_top_v_reg) &&
          `RTM_TIE_STAGE(correction_u_reg) && `RTM_TIE_STAGE(correction_v_reg) &&
          `RTM_TIE_STAGE(out_data_reg);
      wire [CHAIN_W-1:0] lines;
      wire [STEP_OUT:STEP_A1] centres;
      wire [STEP_OUT-1:STEP_M2] averages;
      wire [STEP_OUT:STEP_M2] gradients;
      for (index = 0; index < CHAIN_W; index = index + 1) begin : g_line
        assign lines[index] = `RTM_TIE_STAGE(u_lines.g_array.mem[index]);
      end
      for (index = STEP_A1; index <= STEP_OUT; index = index + 1) begin : g_centre
        assign centres[index] = `RTM_TIE_STAGE(centre_pipe[index]);
      end
      for (index = STEP_M2; index < STEP_OUT; index = index + 1) begin : g_average
        assign averages[index] = `RTM_TIE_STAGE(avg_pipe[index]);
      end
      for (index = STEP_M2; index <= STEP_OUT; index = index + 1) begin : g_gradient
        assign gradients[index] = `RTM_TIE_STAGE(g_pipe[index]);
      end
      assign idle_stages[stage] = !gold.g_stage[stage].u_stage.en_reg;
`undef RTM_TIE_STAGE
      assign tie_stages[stage] = control && datapath && (&lines) && (&centres) && (&averages) &&
          (&gradients);
    end
  endgenerate

`undef RTM_TIE

  wire tie_rest = tie_control && tie_buffers && (&tie_lead) && (&tie_fifo) && (&tie_delay) &&
      (&tie_stages);

  // Keep the chain at rest before the first pass start, so that the loose
  // registers are never read
  wire rest = (gold.mode_reg == 2'd0) && !gold.advance_reg && (&idle_stages);

  // Keep the delay buffer walk inside its words. The model gives the buffer
  // a power-of-two address space, so an address past its depth would read a
  // word that neither copy holds.
  wire chain_mode = (gold.mode_reg == 2'd1) || (gold.mode_reg == 2'd2);
  wire [DELAY_ADDR_W-1:0] delay_lag = gold.lag_reg;
  wire delay_walk = (gold.u_delay.rd_addr_reg < DELAY_DEPTH) &&
      (!chain_mode || (delay_lag > LEAD && delay_lag <= DELAY_DEPTH &&
                       gold.u_delay.rd_addr_reg < delay_lag)) &&
      (!gold.advance_reg || chain_mode);

  // Start both copies in the same state
  always @(*) begin
    if (!past_valid_reg) begin
      assume (tie_rest && tie_loose && tie_head && gold.u_delay.rd_addr_reg < DELAY_DEPTH);
    end
  end

  // Check the tie, which is the induction invariant. The tie of the rest
  // holds from the first step, so it is asserted without a guard, which gives
  // the solver the equalities unconditionally in the induction step.
  always @(*) begin
    a_tie_rest : assert (tie_rest);
    if (past_valid_reg) begin
      a_tie_loose : assert (!primed_reg || tie_loose);
      a_tie_head : assert (!restarted_reg || tie_head);
      a_primed : assert (!primed_reg || restarted_reg);
      a_fresh : assert (!fresh_reg || (restarted_reg && gold.mode_reg == 2'd0 &&
                        !gold.advance_reg && gold.u_delay.rd_addr_reg == 0));
      a_rest : assert (primed_reg || rest);
      a_delay_walk : assert (delay_walk);
    end
  end

  // Check every output
  always @(*) begin
    if (past_valid_reg) begin
      a_s_ready : assert (gold_s_ready == gate_s_ready);
      a_rec_valid : assert (gold_m_valid == gate_m_valid);
      a_rec_data : assert (gold_m_data == gate_m_data);
      a_rec_flags : assert (gold_m_eol == gate_m_eol && gold_m_eof == gate_m_eof);
      a_acc : assert (gold_acc_valid == gate_acc_valid && gold_acc_sum == gate_acc_sum);
      a_busy : assert (gold_busy == gate_busy);
    end
  end

  // Show a start after a reset that followed a pass, and a record leaving,
  // where the copies could part
  reg reset_after_pass_reg;
  always @(posedge clk) begin
    if (!past_valid_reg) begin
      reset_after_pass_reg <= 1'b0;
    end else if (!rst_n && primed_reg) begin
      reset_after_pass_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (past_valid_reg && rst_n) begin
      c_restart : cover (reset_after_pass_reg && start);
      c_record : cover (reset_after_pass_reg && gold_m_valid && m_ready);
    end
  end

endmodule
