// Jacobi stage of the solver chain

module rtm_iter_stage #(
    parameter integer LINE_W = 960,
    parameter integer DIM_W  = 12
) (
    input wire clk,
    input wire rst_n,
    input wire restart,
    input wire en_next,

    input wire [DIM_W-1:0] width,
    input wire [DIM_W-1:0] height,

    input wire        in_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Row flags of the input are checked by the bound checker only
    input wire        in_eol,
    input wire        in_eof,
    // verilator lint_on UNUSEDSIGNAL
    input wire [31:0] in_data,
    input wire [63:0] g_in,

    output wire        out_valid,
    output wire        out_eol,
    output wire        out_eof,
    output wire [31:0] out_data,
    output wire [31:0] out_centre,
    output wire [63:0] out_g
);

  // verilator lint_off UNUSEDPARAM
  // Shared definitions, most of which other units use
  `include "rtm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ADDR_W = (LINE_W > 1) ? $clog2(LINE_W) : 1;
  localparam integer EXP_LSB = RTM_G_R_LSB + RTM_RECIP_MANT_W;

  // Count steps from the arrival of (x+1, y+1)
  localparam integer STEP_A1 = 3;
  localparam integer STEP_M2 = 7;
  localparam integer STEP_P1 = 8;
  localparam integer STEP_S = STEP_P1 + 3;
  localparam integer STEP_T = STEP_S + 5;
  localparam integer STEP_OUT = STEP_T + 4;

  // Set format widths
  localparam integer PAIR_W = RTM_DU_W + 1;
  localparam integer HALF_W = RTM_DU_W + 2;
  localparam integer SUM8_W = RTM_DU_W + 4;
  localparam integer AVG_PART_W = SUM8_W + 9;
  localparam integer AVG_SUM_W = SUM8_W + 18;
  localparam integer PRODUCT_W = 2 * RTM_DU_W;
  localparam integer PRODUCT_LO_W = RTM_GRAD_W + 9;
  localparam integer PRODUCT_HI_W = RTM_GRAD_W + 8;
  localparam integer S_FULL_W = PRODUCT_W + 2;
  localparam integer MANT_PART_W = RTM_S_W + 5;
  localparam integer PM_LOW_W = RTM_S_W + 9;
  localparam integer PM_W = RTM_S_W + 13;
  localparam integer SHIFT_W = PM_W + 5;
  localparam integer T_PART_W = RTM_GRAD_W + 8;
  localparam integer CORRECTION_LOW_W = RTM_GRAD_W + 18;
  localparam integer ROUNDED_W = RTM_GRAD_W + RTM_T_W - 12;

  // Split 43691 into bytes
  localparam integer AVG_MUL_LO_I = RTM_AVG_MUL % 256;
  localparam integer AVG_MUL_HI_I = RTM_AVG_MUL / 256;
  localparam signed [8:0] AVG_MUL_LO = AVG_MUL_LO_I[8:0];
  localparam signed [8:0] AVG_MUL_HI = AVG_MUL_HI_I[8:0];

  // Saturate to the 16-bit two's-complement range
  function automatic [RTM_DU_W-1:0] sat16;
    input signed [47:0] value;
    begin
      if (value > 48'sd32767) begin
        sat16 = 16'h7fff;
      end else if (value < -48'sd32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[RTM_DU_W-1:0];
      end
    end
  endfunction

  // Saturate to the 24-bit step range
  function automatic [RTM_T_W-1:0] sat24;
    input signed [47:0] value;
    begin
      if (value > 48'sd8388607) begin
        sat24 = 24'h7fffff;
      end else if (value < -48'sd8388608) begin
        sat24 = 24'h800000;
      end else begin
        sat24 = value[RTM_T_W-1:0];
      end
    end
  endfunction

  reg en_reg;

  // Register the chain enable locally
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      en_reg <= 1'b0;
    end else begin
      en_reg <= en_next;
    end
  end

  // Count arrivals from the first pixel of a pass
  reg  [DIM_W-1:0] col_reg;
  reg  [DIM_W-1:0] row_reg;
  reg              run_reg;

  wire             take = run_reg | in_valid;
  wire             col_last = (col_reg == width - 1'b1);
  wire             arrival_last = col_last && (row_reg == height);

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      run_reg <= 1'b0;
      col_reg <= {DIM_W{1'b0}};
      row_reg <= {DIM_W{1'b0}};
    end else if (en_reg && take) begin
      if (arrival_last) begin
        run_reg <= 1'b0;
        col_reg <= {DIM_W{1'b0}};
        row_reg <= {DIM_W{1'b0}};
      end else begin
        run_reg <= 1'b1;
        if (col_last) begin
          col_reg <= {DIM_W{1'b0}};
          row_reg <= row_reg + 1'b1;
        end else begin
          col_reg <= col_reg + 1'b1;
        end
      end
    end
  end

  // Register the arrival beside the line read
  reg              arrival_tag_reg;
  reg              arrival_emit_reg;
  reg              arrival_first_reg;
  reg              arrival_last_reg;
  reg              arrival_top_reg;
  reg              arrival_bottom_reg;
  reg [ADDR_W-1:0] arrival_addr_reg;
  reg [      31:0] arrival_data_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      arrival_tag_reg  <= 1'b0;
      arrival_emit_reg <= 1'b0;
    end else if (en_reg) begin
      arrival_tag_reg  <= take;
      arrival_emit_reg <= take && (row_reg != {DIM_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (en_reg) begin
      arrival_first_reg <= (col_reg == {DIM_W{1'b0}});
      arrival_last_reg <= col_last;
      arrival_top_reg <= (row_reg == {{(DIM_W - 1) {1'b0}}, 1'b1});
      arrival_bottom_reg <= (row_reg == height);
      arrival_addr_reg <= col_reg[ADDR_W-1:0];
      arrival_data_reg <= in_data;
    end
  end

  // Keep the older row in 31:0 and the newer in 63:32
  wire [63:0] line_rd;

  rtm_ram_1r1w #(
      .DATA_W(64),
      .DEPTH (LINE_W)
  ) u_lines (
      .clk    (clk),
      .wr_en  (en_reg & arrival_tag_reg),
      .wr_addr(arrival_addr_reg),
      .wr_data({arrival_data_reg, line_rd[63:32]}),
      .rd_en  (en_reg),
      .rd_addr(col_reg[ADDR_W-1:0]),
      .rd_data(line_rd)
  );

  // Form the column with the top and bottom rows replicated
  wire [31:0] col_top = arrival_top_reg ? line_rd[63:32] : line_rd[31:0];
  wire [31:0] col_middle = line_rd[63:32];
  wire [31:0] col_bottom = arrival_bottom_reg ? line_rd[63:32] : arrival_data_reg;

  // Shift columns of bottom, middle and top
  wire [95:0] col_next = {col_bottom, col_middle, col_top};
  reg  [95:0] col0_reg;
  reg  [95:0] col1_reg;
  reg  [95:0] left_reg;
  reg  [95:0] right_reg;
  reg         col0_emit_reg;
  reg         col1_emit_reg;
  reg         col0_first_reg;
  reg         col0_last_reg;
  reg         col1_last_reg;
  reg         col0_bottom_reg;
  reg         col1_bottom_reg;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      col0_emit_reg <= 1'b0;
      col1_emit_reg <= 1'b0;
    end else if (en_reg) begin
      col0_emit_reg <= arrival_emit_reg;
      col1_emit_reg <= col0_emit_reg;
    end
  end

  always @(posedge clk) begin
    if (en_reg) begin
      col0_reg        <= col_next;
      col1_reg        <= col0_reg;
      col0_first_reg  <= arrival_first_reg;
      col0_last_reg   <= arrival_last_reg;
      col1_last_reg   <= col0_last_reg;
      col0_bottom_reg <= arrival_bottom_reg;
      col1_bottom_reg <= col0_bottom_reg;
    end
  end

  // Replicate the border columns a step early. The pair adders then read the
  // window from registers, without the wide select of the border flags.
  always @(posedge clk) begin
    if (en_reg) begin
      left_reg  <= col0_first_reg ? col0_reg : col1_reg;
      right_reg <= col0_last_reg ? col0_reg : col_next;
    end
  end

  wire [95:0] win_left = left_reg;
  wire [95:0] win_right = right_reg;
  wire [95:0] win_centre = col1_reg;

  wire signed [15:0] n_u = win_centre[15:0];
  wire signed [15:0] n_v = win_centre[31:16];
  wire signed [15:0] s_u = win_centre[79:64];
  wire signed [15:0] s_v = win_centre[95:80];
  wire signed [15:0] w_u = win_left[47:32];
  wire signed [15:0] w_v = win_left[63:48];
  wire signed [15:0] e_u = win_right[47:32];
  wire signed [15:0] e_v = win_right[63:48];
  wire signed [15:0] nw_u = win_left[15:0];
  wire signed [15:0] nw_v = win_left[31:16];
  wire signed [15:0] ne_u = win_right[15:0];
  wire signed [15:0] ne_v = win_right[31:16];
  wire signed [15:0] sw_u = win_left[79:64];
  wire signed [15:0] sw_v = win_left[95:80];
  wire signed [15:0] se_u = win_right[79:64];
  wire signed [15:0] se_v = win_right[95:80];

  // Carry flags, centre, avg and record along
  reg [STEP_OUT:STEP_A1] valid_pipe;
  reg [STEP_OUT:STEP_A1] eol_pipe;
  reg [STEP_OUT:STEP_A1] eof_pipe;
  reg [31:0] centre_pipe[STEP_A1:STEP_OUT];
  reg [31:0] avg_pipe[STEP_M2:STEP_OUT-1];
  reg [63:0] g_pipe[STEP_M2:STEP_OUT];

  integer step;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      valid_pipe <= {(STEP_OUT - STEP_A1 + 1) {1'b0}};
    end else if (en_reg) begin
      valid_pipe <= {valid_pipe[STEP_OUT-1:STEP_A1], col1_emit_reg};
    end
  end

  always @(posedge clk) begin
    if (en_reg) begin
      eol_pipe <= {eol_pipe[STEP_OUT-1:STEP_A1], col1_last_reg};
      eof_pipe <= {eof_pipe[STEP_OUT-1:STEP_A1], col1_last_reg & col1_bottom_reg};
      centre_pipe[STEP_A1] <= win_centre[63:32];
      for (step = STEP_A1 + 1; step <= STEP_OUT; step = step + 1) begin
        centre_pipe[step] <= centre_pipe[step-1];
      end
      for (step = STEP_M2 + 1; step <= STEP_OUT - 1; step = step + 1) begin
        avg_pipe[step] <= avg_pipe[step-1];
      end
      g_pipe[STEP_M2] <= g_in;
      for (step = STEP_M2 + 1; step <= STEP_OUT; step = step + 1) begin
        g_pipe[step] <= g_pipe[step-1];
      end
    end
  end

  // Add neighbour pairs
  reg signed [PAIR_W-1:0] vertical_u_reg;
  reg signed [PAIR_W-1:0] horizontal_u_reg;
  reg signed [PAIR_W-1:0] diag_top_u_reg;
  reg signed [PAIR_W-1:0] diag_bottom_u_reg;
  reg signed [PAIR_W-1:0] vertical_v_reg;
  reg signed [PAIR_W-1:0] horizontal_v_reg;
  reg signed [PAIR_W-1:0] diag_top_v_reg;
  reg signed [PAIR_W-1:0] diag_bottom_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      vertical_u_reg <= n_u + s_u;
      horizontal_u_reg <= e_u + w_u;
      diag_top_u_reg <= nw_u + ne_u;
      diag_bottom_u_reg <= sw_u + se_u;
      vertical_v_reg <= n_v + s_v;
      horizontal_v_reg <= e_v + w_v;
      diag_top_v_reg <= nw_v + ne_v;
      diag_bottom_v_reg <= sw_v + se_v;
    end
  end

  // Sum cardinal and diagonal pairs
  reg signed [HALF_W-1:0] cardinal_u_reg;
  reg signed [HALF_W-1:0] diagonal_u_reg;
  reg signed [HALF_W-1:0] cardinal_v_reg;
  reg signed [HALF_W-1:0] diagonal_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      cardinal_u_reg <= vertical_u_reg + horizontal_u_reg;
      diagonal_u_reg <= diag_top_u_reg + diag_bottom_u_reg;
      cardinal_v_reg <= vertical_v_reg + horizontal_v_reg;
      diagonal_v_reg <= diag_top_v_reg + diag_bottom_v_reg;
    end
  end

  // verilator lint_off WIDTHEXPAND
  // Signed operands widen to the width of their sum by sign extension

  // Form sum8
  reg signed [SUM8_W-1:0] sum8_u_reg;
  reg signed [SUM8_W-1:0] sum8_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      sum8_u_reg <= (cardinal_u_reg <<< 1) + diagonal_u_reg;
      sum8_v_reg <= (cardinal_v_reg <<< 1) + diagonal_v_reg;
    end
  end

  // Multiply sum8 by each byte of 43691
  reg signed [AVG_PART_W-1:0] avg_lo_u_reg;
  reg signed [AVG_PART_W-1:0] avg_hi_u_reg;
  reg signed [AVG_PART_W-1:0] avg_lo_v_reg;
  reg signed [AVG_PART_W-1:0] avg_hi_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      avg_lo_u_reg <= sum8_u_reg * AVG_MUL_LO;
      avg_hi_u_reg <= sum8_u_reg * AVG_MUL_HI;
      avg_lo_v_reg <= sum8_v_reg * AVG_MUL_LO;
      avg_hi_v_reg <= sum8_v_reg * AVG_MUL_HI;
    end
  end

  // Combine, round and saturate to avg
  wire signed [AVG_SUM_W-1:0] avg_sum_u = avg_lo_u_reg + (avg_hi_u_reg <<< 8) +
      (1 <<< (RTM_AVG_SHIFT - 1));
  wire signed [AVG_SUM_W-1:0] avg_sum_v = avg_lo_v_reg + (avg_hi_v_reg <<< 8) +
      (1 <<< (RTM_AVG_SHIFT - 1));

  wire [15:0] avg_sat_u = sat16(avg_sum_u >>> RTM_AVG_SHIFT);
  wire [15:0] avg_sat_v = sat16(avg_sum_v >>> RTM_AVG_SHIFT);

  always @(posedge clk) begin
    if (en_reg) begin
      avg_pipe[STEP_M2] <= {avg_sat_v, avg_sat_u};
    end
  end

  wire signed [15:0] avg_u = avg_pipe[STEP_M2][15:0];
  wire signed [15:0] avg_v = avg_pipe[STEP_M2][31:16];
  wire signed [15:0] ix_in = g_pipe[STEP_M2][RTM_G_IX_LSB+:RTM_GRAD_W];
  wire signed [15:0] iy_in = g_pipe[STEP_M2][RTM_G_IY_LSB+:RTM_GRAD_W];

  // Multiply gradients by each byte of avg
  wire signed [8:0] avg_lo_u = {1'b0, avg_u[7:0]};
  wire signed [7:0] avg_hi_u = avg_u[15:8];
  wire signed [8:0] avg_lo_v = {1'b0, avg_v[7:0]};
  wire signed [7:0] avg_hi_v = avg_v[15:8];
  reg signed [PRODUCT_LO_W-1:0] product_lo_u_reg;
  reg signed [PRODUCT_HI_W-1:0] product_hi_u_reg;
  reg signed [PRODUCT_LO_W-1:0] product_lo_v_reg;
  reg signed [PRODUCT_HI_W-1:0] product_hi_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      product_lo_u_reg <= ix_in * avg_lo_u;
      product_hi_u_reg <= ix_in * avg_hi_u;
      product_lo_v_reg <= iy_in * avg_lo_v;
      product_hi_v_reg <= iy_in * avg_hi_v;
    end
  end

  // Combine the byte products
  reg signed [PRODUCT_W-1:0] product_u_reg;
  reg signed [PRODUCT_W-1:0] product_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      product_u_reg <= product_lo_u_reg + (product_hi_u_reg <<< 8);
      product_v_reg <= product_lo_v_reg + (product_hi_v_reg <<< 8);
    end
  end

  // Add the products
  reg signed [S_FULL_W-1:0] product_sum_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      product_sum_reg <= product_u_reg + product_v_reg;
    end
  end

  // Add It and round to S
  wire signed [15:0] it_value = g_pipe[STEP_S-1][RTM_G_IT_LSB+:RTM_GRAD_W];
  wire signed [26:0] it_term = {it_value, 1'b1, 10'd0};
  wire signed [S_FULL_W-1:0] s_sum = product_sum_reg + it_term;
  // verilator lint_off UNUSEDSIGNAL
  // S keeps 24 bits, the rest are sign copies
  wire signed [S_FULL_W-1:0] s_round = s_sum >>> 11;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [RTM_S_W-1:0] s_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      s_reg <= s_round[RTM_S_W-1:0];
    end
  end

  // Multiply S by each mantissa nibble
  wire [11:0] mantissa = {1'b1, g_pipe[STEP_S][RTM_G_R_LSB+:RTM_RECIP_MANT_W]};
  wire signed [4:0] mantissa_lo = {1'b0, mantissa[3:0]};
  wire signed [4:0] mantissa_mid = {1'b0, mantissa[7:4]};
  wire signed [4:0] mantissa_hi = {1'b0, mantissa[11:8]};
  reg signed [MANT_PART_W-1:0] pm_lo_reg;
  reg signed [MANT_PART_W-1:0] pm_mid_reg;
  reg signed [MANT_PART_W-1:0] pm_hi_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      pm_lo_reg  <= s_reg * mantissa_lo;
      pm_mid_reg <= s_reg * mantissa_mid;
      pm_hi_reg  <= s_reg * mantissa_hi;
    end
  end

  // Combine the low nibbles, then add the high one into Pm
  reg signed [PM_LOW_W-1:0] pm_low_reg;
  reg signed [MANT_PART_W-1:0] pm_top_reg;
  reg signed [PM_W-1:0] pm_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      pm_low_reg <= pm_lo_reg + (pm_mid_reg <<< 4);
      pm_top_reg <= pm_hi_reg;
      pm_reg     <= pm_low_reg + (pm_top_reg <<< 8);
    end
  end

  // Shift Pm << 5 right by E. This is exact for E <= 4, and for E > 4 it
  // keeps the bit below the rounding point, so one shifter serves both cases.
  wire [RTM_RECIP_EXP_W-1:0] exponent_shift = g_pipe[STEP_T-2][EXP_LSB+:RTM_RECIP_EXP_W];
  wire signed [SHIFT_W-1:0] pm_wide = {pm_reg, 5'd0};
  reg signed [SHIFT_W-1:0] shifted_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      shifted_reg <= pm_wide >>> exponent_shift;
    end
  end

  // Round a right shift and saturate to t
  wire [RTM_RECIP_EXP_W-1:0] exponent_round = g_pipe[STEP_T-1][EXP_LSB+:RTM_RECIP_EXP_W];
  wire signed [SHIFT_W-1:0] rounded = shifted_reg + {{(SHIFT_W - 1) {1'b0}}, (exponent_round > 5'd4)};
  wire [RTM_T_W-1:0] t_sat = sat24(rounded >>> 1);
  reg signed [RTM_T_W-1:0] t_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      t_reg <= t_sat;
    end
  end

  // Multiply each gradient by each byte of t
  wire signed [15:0] ix_late = g_pipe[STEP_T][RTM_G_IX_LSB+:RTM_GRAD_W];
  wire signed [15:0] iy_late = g_pipe[STEP_T][RTM_G_IY_LSB+:RTM_GRAD_W];
  wire signed [8:0] t_lo = {1'b0, t_reg[7:0]};
  wire signed [8:0] t_mid = {1'b0, t_reg[15:8]};
  wire signed [7:0] t_hi = t_reg[23:16];
  reg signed [T_PART_W:0] correction_lo_u_reg;
  reg signed [T_PART_W:0] correction_mid_u_reg;
  reg signed [T_PART_W-1:0] correction_hi_u_reg;
  reg signed [T_PART_W:0] correction_lo_v_reg;
  reg signed [T_PART_W:0] correction_mid_v_reg;
  reg signed [T_PART_W-1:0] correction_hi_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      correction_lo_u_reg  <= ix_late * t_lo;
      correction_mid_u_reg <= ix_late * t_mid;
      correction_hi_u_reg  <= ix_late * t_hi;
      correction_lo_v_reg  <= iy_late * t_lo;
      correction_mid_v_reg <= iy_late * t_mid;
      correction_hi_v_reg  <= iy_late * t_hi;
    end
  end

  // Combine the low bytes with the rounding bit and drop the low 14 bits
  // verilator lint_off UNUSEDSIGNAL
  // The low 14 bits fall away in the rounding shift
  wire signed [CORRECTION_LOW_W-1:0] correction_low_u = correction_lo_u_reg +
      (correction_mid_u_reg <<< 8) + (1 <<< 13);
  wire signed [CORRECTION_LOW_W-1:0] correction_low_v = correction_lo_v_reg +
      (correction_mid_v_reg <<< 8) + (1 <<< 13);
  // verilator lint_on UNUSEDSIGNAL
  reg signed [CORRECTION_LOW_W-15:0] correction_low_u_reg;
  reg signed [CORRECTION_LOW_W-15:0] correction_low_v_reg;
  reg signed [T_PART_W-1:0] correction_top_u_reg;
  reg signed [T_PART_W-1:0] correction_top_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      correction_low_u_reg <= correction_low_u[CORRECTION_LOW_W-1:14];
      correction_low_v_reg <= correction_low_v[CORRECTION_LOW_W-1:14];
      correction_top_u_reg <= correction_hi_u_reg;
      correction_top_v_reg <= correction_hi_v_reg;
    end
  end

  // Add the high byte after the rounding shift. The byte sits above bit 14,
  // so the shift of the low part alone gives the same sum.
  reg signed [ROUNDED_W-1:0] correction_u_reg;
  reg signed [ROUNDED_W-1:0] correction_v_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      correction_u_reg <= correction_low_u_reg + (correction_top_u_reg <<< 2);
      correction_v_reg <= correction_low_v_reg + (correction_top_v_reg <<< 2);
    end
  end

  // Subtract from avg and saturate
  wire signed [15:0] avg_late_u = avg_pipe[STEP_OUT-1][15:0];
  wire signed [15:0] avg_late_v = avg_pipe[STEP_OUT-1][31:16];
  wire signed [ROUNDED_W:0] next_u = avg_late_u - correction_u_reg;
  wire signed [ROUNDED_W:0] next_v = avg_late_v - correction_v_reg;
  wire [15:0] next_sat_u = sat16(next_u);
  wire [15:0] next_sat_v = sat16(next_v);
  reg [31:0] out_data_reg;

  always @(posedge clk) begin
    if (en_reg) begin
      out_data_reg <= {next_sat_v, next_sat_u};
    end
  end

  // verilator lint_on WIDTHEXPAND

  assign out_valid  = valid_pipe[STEP_OUT];
  assign out_eol    = eol_pipe[STEP_OUT];
  assign out_eof    = eof_pipe[STEP_OUT];
  assign out_data   = out_data_reg;
  assign out_centre = centre_pipe[STEP_OUT];
  assign out_g      = g_pipe[STEP_OUT];

endmodule
