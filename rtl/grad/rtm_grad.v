// Spatio-temporal gradients and reciprocal

`include "rtm_widths.vh"

module rtm_grad #(
    parameter integer LINE_W  = 960,
    parameter integer PCFG_W  = `RTM_PCFG_W,
    parameter integer TUPLE_W = 48,
    parameter integer G_W     = 64
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               pass_start,
    input  wire [ PCFG_W-1:0] pcfg,
    input  wire               s_luma_valid,
    output wire               s_luma_ready,
    input  wire [TUPLE_W-1:0] s_luma_data,
    // Rows and the frame are counted against the pass size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire               s_luma_eol,
    input  wire               s_luma_eof,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire               m_grad_valid,
    input  wire               m_grad_ready,
    output wire [    G_W-1:0] m_grad_data,
    output wire               m_grad_eol,
    output wire               m_grad_eof
);

  // Shared definitions hold many constants this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DIM_W = RTM_DIM_W;
  localparam integer LW = RTM_LUMA_W;
  localparam integer TW = LW + 1;
  localparam integer OW = LW + 2;
  localparam integer PW = OW + RTM_COEF_W;
  localparam integer SW = PW + 1;
  localparam integer AT_W = LW + TW;
  localparam integer COL_W = LW + 2 * TW;
  localparam integer OUT_W = G_W + 2;
  localparam integer ADDR_W = (LINE_W > 1) ? $clog2(LINE_W) : 1;
  localparam integer SHIFT_V = RTM_COEF_FRAC;
  localparam integer SHIFT_H = RTM_COEF_FRAC + 1;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_FLUSH = 2'd2;

  // Round, shift and saturate to a signed width, sign-extended to 18 bits
  function automatic [OW-1:0] round_sat;
    input signed [39:0] value;
    input integer shift;
    input integer bits;
    reg signed [39:0] rounded;
    reg signed [39:0] high;
    reg signed [39:0] low;
    begin
      rounded = (value + (40'sd1 <<< (shift - 1))) >>> shift;
      high = (40'sd1 <<< (bits - 1)) - 40'sd1;
      low = -(40'sd1 <<< (bits - 1));
      if (rounded > high) round_sat = high[OW-1:0];
      else if (rounded < low) round_sat = low[OW-1:0];
      else round_sat = rounded[OW-1:0];
    end
  endfunction

  // Round, shift and saturate to an unsigned 16-bit value
  function automatic [LW-1:0] round_satu;
    input signed [39:0] value;
    input integer shift;
    reg signed [39:0] rounded;
    begin
      rounded = (value + (40'sd1 <<< (shift - 1))) >>> shift;
      if (rounded < 40'sd0) round_satu = {LW{1'b0}};
      else if (rounded > 40'sd65535) round_satu = {LW{1'b1}};
      else round_satu = rounded[LW-1:0];
    end
  endfunction

  // Pass settings
  reg tri_reg;
  reg [15:0] p0_reg;
  reg [15:0] p1_reg;
  reg [15:0] d1_reg;
  reg [15:0] alpha2_reg;
  reg [DIM_W-1:0] width_reg;
  reg [DIM_W-1:0] height_reg;
  reg start_reg;

  // Input side
  reg in_open_reg;
  reg [DIM_W-1:0] in_x_reg;
  reg [DIM_W-1:0] in_y_reg;

  // Temporal filter
  reg [5:0] t_valid_reg;
  reg [TW-1:0] t1_sum_reg;
  reg [TW-1:0] t1_diff_reg;
  reg [LW-1:0] t1_i0_reg;
  reg [LW-1:0] t_avg_reg[1:5];
  reg [TW-1:0] t_step_reg[1:5];
  reg [SW-1:0] t5_sum_reg;
  reg [PW-1:0] t5_diff_reg;
  reg [LW-1:0] t6_a_reg;
  reg [TW-1:0] t6_t_reg;

  // Vertical filter
  reg [DIM_W-1:0] v_x_reg;
  reg [DIM_W-1:0] v_y_reg;
  reg [1:0] v_state_reg;
  reg [8:1] v_valid_reg;
  reg [8:1] v_first_reg;
  reg [8:1] v_last_reg;
  reg [8:1] v_lrow_reg;
  reg [AT_W-1:0] v1_cur_reg;
  reg v1_par_reg;
  reg v1_top_clamp_reg;
  reg [AT_W-1:0] v2_top_reg;
  reg [AT_W-1:0] v2_mid_reg;
  reg [AT_W-1:0] v2_bot_reg;
  reg [OW-1:0] v3_sum_a_reg;
  reg [OW-1:0] v3_diff_a_reg;
  reg [OW-1:0] v3_sum_t_reg;
  reg [OW-1:0] v3_mid_a_reg;
  reg [OW-1:0] v3_mid_t_reg;
  reg [SW-1:0] v7_pa_reg;
  reg [PW-1:0] v7_da_reg;
  reg [SW-1:0] v7_pt_reg;
  reg [COL_W-1:0] v8_col_reg;
  wire [AT_W-1:0] buf0_rd_data;
  wire [AT_W-1:0] buf1_rd_data;

  // Horizontal filter
  reg [COL_W-1:0] prev1_reg;
  reg [COL_W-1:0] prev2_reg;
  reg pending_reg;
  reg pending_lrow_reg;
  reg [7:1] h_valid_reg;
  reg [7:1] h_eol_reg;
  reg [7:1] h_eof_reg;
  reg [COL_W-1:0] h1_left_reg;
  // The centre column's PA has no tap
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COL_W-1:0] h1_mid_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [COL_W-1:0] h1_right_reg;
  reg [OW-1:0] h2_diff_pa_reg;
  reg [OW-1:0] h2_sum_da_reg;
  reg [OW-1:0] h2_mid_da_reg;
  reg [OW-1:0] h2_sum_pt_reg;
  reg [OW-1:0] h2_mid_pt_reg;
  reg [PW-1:0] h6_ix_reg;
  reg [SW-1:0] h6_iy_reg;
  reg [SW-1:0] h6_it_reg;
  reg [RTM_GRAD_W-1:0] h7_ix_reg;
  reg [RTM_GRAD_W-1:0] h7_iy_reg;
  reg [RTM_GRAD_W-1:0] h7_it_reg;

  // Reciprocal and output
  wire recip_valid;
  wire [G_W-1:0] recip_data;
  wire recip_eol;
  wire recip_eof;
  wire fifo_ready;
  wire [OUT_W-1:0] fifo_data;
  // Occupancy is not needed, the ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire advance = ~recip_valid | fifo_ready;
  wire accept = s_luma_valid & s_luma_ready;
  wire in_x_last = (in_x_reg == width_reg - 1'b1);
  wire v_running = (v_state_reg == STATE_RUN);
  wire v_flushing = (v_state_reg == STATE_FLUSH);
  wire v_take = advance & t_valid_reg[5] & v_running;
  wire v_issue = v_take | (advance & v_flushing);
  wire v_x_last = (v_x_reg == width_reg - 1'b1);
  wire v_row_out = (v_y_reg != {DIM_W{1'b0}}) | v_flushing;

  wire [LW-1:0] in_i0 = s_luma_data[RTM_TUPLE_I0_LSB+:LW];
  wire [LW-1:0] in_ip = s_luma_data[RTM_TUPLE_IP_LSB+:LW];
  wire [LW-1:0] in_im = s_luma_data[RTM_TUPLE_IM_LSB+:LW];
  // The halving drops the low bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LW:0] in_pair = {1'b0, in_i0} + {1'b0, in_ip} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Products, three stages each
  wire [PW-1:0] t_prod_a;
  wire [PW-1:0] t_prod_b;
  wire [PW-1:0] t_prod_d;
  wire [PW-1:0] v_prod_pa;
  wire [PW-1:0] v_prod_ma;
  wire [PW-1:0] v_prod_da;
  wire [PW-1:0] v_prod_pt;
  wire [PW-1:0] v_prod_mt;
  wire [PW-1:0] h_prod_ix;
  wire [PW-1:0] h_prod_iy;
  wire [PW-1:0] h_prod_my;
  wire [PW-1:0] h_prod_it;
  wire [PW-1:0] h_prod_mt;

  // Column of three rows, clamped at the top and bottom
  wire [AT_W-1:0] col_mid = v1_par_reg ? buf0_rd_data : buf1_rd_data;
  wire [AT_W-1:0] col_old = v1_par_reg ? buf1_rd_data : buf0_rd_data;
  wire [AT_W-1:0] col_top = v1_top_clamp_reg ? col_mid : col_old;
  wire [AT_W-1:0] col_bot = v_lrow_reg[1] ? col_mid : v1_cur_reg;

  wire [LW-1:0] top_a = v2_top_reg[TW+:LW];
  wire [LW-1:0] mid_a = v2_mid_reg[TW+:LW];
  wire [LW-1:0] bot_a = v2_bot_reg[TW+:LW];
  wire [TW-1:0] top_t = v2_top_reg[0+:TW];
  wire [TW-1:0] mid_t = v2_mid_reg[0+:TW];
  wire [TW-1:0] bot_t = v2_bot_reg[0+:TW];

  // Window fields: PA in the top bits, then DA, then PT
  wire [LW-1:0] left_pa = h1_left_reg[2*TW+:LW];
  wire [LW-1:0] right_pa = h1_right_reg[2*TW+:LW];
  wire [TW-1:0] left_da = h1_left_reg[TW+:TW];
  wire [TW-1:0] mid_da = h1_mid_reg[TW+:TW];
  wire [TW-1:0] right_da = h1_right_reg[TW+:TW];
  wire [TW-1:0] left_pt = h1_left_reg[0+:TW];
  wire [TW-1:0] mid_pt = h1_mid_reg[0+:TW];
  wire [TW-1:0] right_pt = h1_right_reg[0+:TW];

  wire emit_col = v_valid_reg[8] & ~v_first_reg[8];
  wire emit_pending = pending_reg & (~v_valid_reg[8] | v_first_reg[8]);

  // Temporal results, the rounded values fit 16 and 17 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OW-1:0] t_a_tri = {
    2'b00, round_satu({{(40 - SW) {t5_sum_reg[SW-1]}}, t5_sum_reg}, SHIFT_V)
  };
  wire [OW-1:0] t_t_tri = round_sat({{(40 - PW) {t5_diff_reg[PW-1]}}, t5_diff_reg}, SHIFT_V, TW);
  wire [OW-1:0] v_pa = {2'b00, round_satu({{(40 - SW) {v7_pa_reg[SW-1]}}, v7_pa_reg}, SHIFT_V)};
  wire [OW-1:0] v_da = round_sat({{(40 - PW) {v7_da_reg[PW-1]}}, v7_da_reg}, SHIFT_V, TW);
  wire [OW-1:0] v_pt = round_sat({{(40 - SW) {v7_pt_reg[SW-1]}}, v7_pt_reg}, SHIFT_V, TW);
  wire [OW-1:0] h_ix = round_sat({{(40 - PW) {h6_ix_reg[PW-1]}}, h6_ix_reg}, SHIFT_H, RTM_GRAD_W);
  wire [OW-1:0] h_iy = round_sat({{(40 - SW) {h6_iy_reg[SW-1]}}, h6_iy_reg}, SHIFT_H, RTM_GRAD_W);
  wire [OW-1:0] h_it = round_sat({{(40 - SW) {h6_it_reg[SW-1]}}, h6_it_reg}, SHIFT_H, RTM_GRAD_W);
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_luma_ready = advance & in_open_reg;

  // Latch the pass settings
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tri_reg    <= 1'b0;
      p0_reg     <= 16'd0;
      p1_reg     <= 16'd0;
      d1_reg     <= 16'd0;
      alpha2_reg <= 16'd0;
      width_reg  <= {DIM_W{1'b0}};
      height_reg <= {DIM_W{1'b0}};
      start_reg  <= 1'b0;
    end else begin
      start_reg <= pass_start && ((pcfg[RTM_PCFG_KIND_LSB+:3] == RTM_PASS_SOLVE0) ||
                                  (pcfg[RTM_PCFG_KIND_LSB+:3] == RTM_PASS_GRAD));
      if (pass_start) begin
        tri_reg    <= pcfg[RTM_PCFG_TRI_BIT];
        p0_reg     <= pcfg[RTM_PCFG_P0_LSB+:16];
        p1_reg     <= pcfg[RTM_PCFG_P1_LSB+:16];
        d1_reg     <= pcfg[RTM_PCFG_D1_LSB+:16];
        alpha2_reg <= pcfg[RTM_PCFG_ALPHA2_LSB+:16];
        width_reg  <= pcfg[RTM_PCFG_WIDTH_LSB+:DIM_W];
        height_reg <= pcfg[RTM_PCFG_HEIGHT_LSB+:DIM_W];
      end
    end
  end

  // Count input pixels and close the frame after the last one
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      in_open_reg <= 1'b0;
      in_x_reg    <= {DIM_W{1'b0}};
      in_y_reg    <= {DIM_W{1'b0}};
    end else if (start_reg) begin
      in_open_reg <= 1'b1;
      in_x_reg    <= {DIM_W{1'b0}};
      in_y_reg    <= {DIM_W{1'b0}};
    end else if (accept) begin
      if (in_x_last) begin
        in_x_reg <= {DIM_W{1'b0}};
        in_y_reg <= in_y_reg + 1'b1;
        if (in_y_reg == height_reg - 1'b1) begin
          in_open_reg <= 1'b0;
        end
      end else begin
        in_x_reg <= in_x_reg + 1'b1;
      end
    end
  end

  // Valid bits, all stages advance together
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      t_valid_reg <= 6'd0;
      v_valid_reg <= 8'd0;
      h_valid_reg <= 7'd0;
      pending_reg <= 1'b0;
    end else if (advance) begin
      t_valid_reg <= {t_valid_reg[4:0], accept};
      v_valid_reg <= {v_valid_reg[7:1], v_issue & v_row_out};
      h_valid_reg <= {h_valid_reg[6:1], emit_col | emit_pending};
      if (v_valid_reg[8] && v_last_reg[8]) begin
        pending_reg <= 1'b1;
      end else if (emit_pending) begin
        pending_reg <= 1'b0;
      end
    end
  end

  // Form the frame sums and differences
  always @(posedge clk) begin
    if (advance) begin
      t1_sum_reg    <= {1'b0, in_im} + {1'b0, in_ip};
      t1_diff_reg   <= {1'b0, in_ip} - {1'b0, in_im};
      t1_i0_reg     <= in_i0;
      t_avg_reg[1]  <= in_pair[LW:1];
      t_step_reg[1] <= {1'b0, in_ip} - {1'b0, in_i0};
      t_avg_reg[2]  <= t_avg_reg[1];
      t_step_reg[2] <= t_step_reg[1];
      t_avg_reg[3]  <= t_avg_reg[2];
      t_step_reg[3] <= t_step_reg[2];
      t_avg_reg[4]  <= t_avg_reg[3];
      t_step_reg[4] <= t_step_reg[3];
      t_avg_reg[5]  <= t_avg_reg[4];
      t_step_reg[5] <= t_step_reg[4];
    end
  end

  rtm_grad_mul u_t_mul_a (
      .clk    (clk),
      .en     (advance),
      .coef   (p1_reg),
      .operand({1'b0, t1_sum_reg}),
      .product(t_prod_a)
  );

  rtm_grad_mul u_t_mul_b (
      .clk    (clk),
      .en     (advance),
      .coef   (p0_reg),
      .operand({2'b00, t1_i0_reg}),
      .product(t_prod_b)
  );

  rtm_grad_mul u_t_mul_d (
      .clk    (clk),
      .en     (advance),
      .coef   (d1_reg),
      .operand({t1_diff_reg[TW-1], t1_diff_reg}),
      .product(t_prod_d)
  );

  // Weigh the frames, then pick the mode
  always @(posedge clk) begin
    if (advance) begin
      t5_sum_reg  <= {t_prod_a[PW-1], t_prod_a} + {t_prod_b[PW-1], t_prod_b};
      t5_diff_reg <= t_prod_d;
      t6_a_reg    <= tri_reg ? t_a_tri[LW-1:0] : t_avg_reg[5];
      t6_t_reg    <= tri_reg ? t_t_tri[TW-1:0] : t_step_reg[5];
    end
  end

  // Line buffers, row y in buffer y mod 2
  rtm_ram_1r1w #(
      .DATA_W(AT_W),
      .DEPTH (LINE_W)
  ) u_buf0 (
      .clk    (clk),
      .wr_en  (v_take & ~v_y_reg[0]),
      .wr_addr(v_x_reg[ADDR_W-1:0]),
      .wr_data({t6_a_reg, t6_t_reg}),
      .rd_en  (v_issue),
      .rd_addr(v_x_reg[ADDR_W-1:0]),
      .rd_data(buf0_rd_data)
  );

  rtm_ram_1r1w #(
      .DATA_W(AT_W),
      .DEPTH (LINE_W)
  ) u_buf1 (
      .clk    (clk),
      .wr_en  (v_take & v_y_reg[0]),
      .wr_addr(v_x_reg[ADDR_W-1:0]),
      .wr_data({t6_a_reg, t6_t_reg}),
      .rd_en  (v_issue),
      .rd_addr(v_x_reg[ADDR_W-1:0]),
      .rd_data(buf1_rd_data)
  );

  // Scan the rows, then one more row to flush the last output row
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      v_state_reg <= STATE_IDLE;
      v_x_reg     <= {DIM_W{1'b0}};
      v_y_reg     <= {DIM_W{1'b0}};
    end else if (start_reg) begin
      v_state_reg <= STATE_RUN;
      v_x_reg     <= {DIM_W{1'b0}};
      v_y_reg     <= {DIM_W{1'b0}};
    end else if (v_issue) begin
      if (v_x_last) begin
        v_x_reg <= {DIM_W{1'b0}};
        v_y_reg <= v_y_reg + 1'b1;
        if (v_flushing) begin
          v_state_reg <= STATE_IDLE;
        end else if (v_y_reg == height_reg - 1'b1) begin
          v_state_reg <= STATE_FLUSH;
        end
      end else begin
        v_x_reg <= v_x_reg + 1'b1;
      end
    end
  end

  // Read the rows above and form the column
  always @(posedge clk) begin
    if (advance) begin
      v1_cur_reg       <= {t6_a_reg, t6_t_reg};
      v1_par_reg       <= v_y_reg[0];
      v1_top_clamp_reg <= (v_y_reg == {{(DIM_W - 1) {1'b0}}, 1'b1});
      v_first_reg      <= {v_first_reg[7:1], v_x_reg == {DIM_W{1'b0}}};
      v_last_reg       <= {v_last_reg[7:1], v_x_last};
      v_lrow_reg       <= {v_lrow_reg[7:1], v_flushing};
      v2_top_reg       <= col_top;
      v2_mid_reg       <= col_mid;
      v2_bot_reg       <= col_bot;
    end
  end

  // Vertical operands
  always @(posedge clk) begin
    if (advance) begin
      v3_sum_a_reg  <= {2'b00, top_a} + {2'b00, bot_a};
      v3_diff_a_reg <= {2'b00, bot_a} - {2'b00, top_a};
      v3_sum_t_reg  <= {top_t[TW-1], top_t} + {bot_t[TW-1], bot_t};
      v3_mid_a_reg  <= {2'b00, mid_a};
      v3_mid_t_reg  <= {mid_t[TW-1], mid_t};
    end
  end

  rtm_grad_mul u_v_mul_pa (
      .clk    (clk),
      .en     (advance),
      .coef   (p1_reg),
      .operand(v3_sum_a_reg),
      .product(v_prod_pa)
  );

  rtm_grad_mul u_v_mul_ma (
      .clk    (clk),
      .en     (advance),
      .coef   (p0_reg),
      .operand(v3_mid_a_reg),
      .product(v_prod_ma)
  );

  rtm_grad_mul u_v_mul_da (
      .clk    (clk),
      .en     (advance),
      .coef   (d1_reg),
      .operand(v3_diff_a_reg),
      .product(v_prod_da)
  );

  rtm_grad_mul u_v_mul_pt (
      .clk    (clk),
      .en     (advance),
      .coef   (p1_reg),
      .operand(v3_sum_t_reg),
      .product(v_prod_pt)
  );

  rtm_grad_mul u_v_mul_mt (
      .clk    (clk),
      .en     (advance),
      .coef   (p0_reg),
      .operand(v3_mid_t_reg),
      .product(v_prod_mt)
  );

  // Sum the taps, then round and saturate
  always @(posedge clk) begin
    if (advance) begin
      v7_pa_reg  <= {v_prod_pa[PW-1], v_prod_pa} + {v_prod_ma[PW-1], v_prod_ma};
      v7_da_reg  <= v_prod_da;
      v7_pt_reg  <= {v_prod_pt[PW-1], v_prod_pt} + {v_prod_mt[PW-1], v_prod_mt};
      v8_col_reg <= {v_pa[LW-1:0], v_da[TW-1:0], v_pt[TW-1:0]};
    end
  end

  // Slide the window, clamped at the left and right columns. The last column
  // of a row is emitted in the slot of the next row's first column, or alone
  // when no column follows, so a row costs no extra cycle.
  always @(posedge clk) begin
    if (advance) begin
      h1_left_reg <= prev2_reg;
      h1_mid_reg  <= prev1_reg;
      if (emit_pending) begin
        h1_right_reg <= prev1_reg;
        h_eol_reg[1] <= 1'b1;
        h_eof_reg[1] <= pending_lrow_reg;
      end else begin
        h1_right_reg <= v8_col_reg;
        h_eol_reg[1] <= 1'b0;
        h_eof_reg[1] <= 1'b0;
      end
      if (v_valid_reg[8]) begin
        prev1_reg <= v8_col_reg;
        prev2_reg <= v_first_reg[8] ? v8_col_reg : prev1_reg;
        if (v_last_reg[8]) begin
          pending_lrow_reg <= v_lrow_reg[8];
        end
      end
      h_eol_reg[7:2] <= h_eol_reg[6:1];
      h_eof_reg[7:2] <= h_eof_reg[6:1];
    end
  end

  // Horizontal operands
  always @(posedge clk) begin
    if (advance) begin
      h2_diff_pa_reg <= {2'b00, right_pa} - {2'b00, left_pa};
      h2_sum_da_reg  <= {left_da[TW-1], left_da} + {right_da[TW-1], right_da};
      h2_mid_da_reg  <= {mid_da[TW-1], mid_da};
      h2_sum_pt_reg  <= {left_pt[TW-1], left_pt} + {right_pt[TW-1], right_pt};
      h2_mid_pt_reg  <= {mid_pt[TW-1], mid_pt};
    end
  end

  rtm_grad_mul u_h_mul_ix (
      .clk    (clk),
      .en     (advance),
      .coef   (d1_reg),
      .operand(h2_diff_pa_reg),
      .product(h_prod_ix)
  );

  rtm_grad_mul u_h_mul_iy (
      .clk    (clk),
      .en     (advance),
      .coef   (p1_reg),
      .operand(h2_sum_da_reg),
      .product(h_prod_iy)
  );

  rtm_grad_mul u_h_mul_my (
      .clk    (clk),
      .en     (advance),
      .coef   (p0_reg),
      .operand(h2_mid_da_reg),
      .product(h_prod_my)
  );

  rtm_grad_mul u_h_mul_it (
      .clk    (clk),
      .en     (advance),
      .coef   (p1_reg),
      .operand(h2_sum_pt_reg),
      .product(h_prod_it)
  );

  rtm_grad_mul u_h_mul_mt (
      .clk    (clk),
      .en     (advance),
      .coef   (p0_reg),
      .operand(h2_mid_pt_reg),
      .product(h_prod_mt)
  );

  // Sum the taps, then round and saturate to Q10.5
  always @(posedge clk) begin
    if (advance) begin
      h6_ix_reg <= h_prod_ix;
      h6_iy_reg <= {h_prod_iy[PW-1], h_prod_iy} + {h_prod_my[PW-1], h_prod_my};
      h6_it_reg <= {h_prod_it[PW-1], h_prod_it} + {h_prod_mt[PW-1], h_prod_mt};
      h7_ix_reg <= h_ix[RTM_GRAD_W-1:0];
      h7_iy_reg <= h_iy[RTM_GRAD_W-1:0];
      h7_it_reg <= h_it[RTM_GRAD_W-1:0];
    end
  end

  rtm_grad_recip u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .en     (advance),
      .alpha2 (alpha2_reg),
      .s_valid(h_valid_reg[7]),
      .s_ix   (h7_ix_reg),
      .s_iy   (h7_iy_reg),
      .s_it   (h7_it_reg),
      .s_eol  (h_eol_reg[7]),
      .s_eof  (h_eof_reg[7]),
      .m_valid(recip_valid),
      .m_data (recip_data),
      .m_eol  (recip_eol),
      .m_eof  (recip_eof)
  );

  // Decouple the stall from the output ready
  rtm_fifo #(
      .DATA_W(OUT_W),
      .DEPTH (2)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(recip_valid),
      .s_ready(fifo_ready),
      .s_data ({recip_eof, recip_eol, recip_data}),
      .m_valid(m_grad_valid),
      .m_ready(m_grad_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  assign m_grad_data = fifo_data[G_W-1:0];
  assign m_grad_eol  = fifo_data[G_W];
  assign m_grad_eof  = fifo_data[G_W+1];

endmodule
