// One pyramid level: five-tap filter, horizontal then vertical, 2:1 decimation

module rtm_pyr_level #(
    parameter integer LANES = 1,
    parameter integer OUT_W = 960,
    parameter integer DIM_W = 12
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    input  wire                start,
    input  wire [   DIM_W-1:0] width,
    input  wire [   DIM_W-1:0] height,
    input  wire [         8:0] k0,
    input  wire [         7:0] k1,
    input  wire [         7:0] k2,
    input  wire                s_valid,
    output wire                s_ready,
    input  wire [32*LANES-1:0] s_data,
    input  wire                s_eol,
    input  wire                s_eof,
    output wire                m_valid,
    input  wire                m_ready,
    output wire [16*LANES-1:0] m_data,
    output wire [   LANES-1:0] m_mask,
    output wire                m_eol,
    output wire                m_eof
);

  localparam integer PW = 16;
  localparam integer IN_PIX = 2 * LANES;
  localparam integer WIN_PIX = IN_PIX + 3;
  localparam integer LANE_W = PW * LANES;
  localparam integer DEPTH = (OUT_W + LANES - 1) / LANES;
  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer SUM_W = PW + 1;
  localparam integer PROD_W = SUM_W + 9;
  localparam integer ACC_W = PROD_W + 1;
  localparam integer PARTS_W = 2 * ACC_W;
  localparam integer TAPS = 5;
  localparam integer FIFO_W = LANE_W + LANES + 2;
  localparam integer SHIFT = 8;
  localparam integer ROWS = 4;
  localparam integer COLUMN_W = ROWS * LANE_W;
  localparam integer DIGITS_W = 15;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_FLUSH = 2'd2;
  localparam [ACC_W-1:0] HALF = 27'd128;

  // Row geometry. Halve first and add the odd bit, because 4095 + 1 does not
  // fit DIM_W bits. The row count is one bit wider to reach flush row 4096.
  wire [DIM_W-1:0] out_width = width[DIM_W-1:1] + {{(DIM_W - 1) {1'b0}}, width[0]};
  wire [DIM_W-1:0] out_height = height[DIM_W-1:1] + {{(DIM_W - 1) {1'b0}}, height[0]};
  wire [DIM_W-1:0] row_transfers = (LANES > 1) ? (out_width + 1'b1) >> 1 : out_width;
  wire [DIM_W:0] flush_row = {out_height, 1'b0};

  // Horizontal window
  reg h_open_reg;
  reg have_cur_reg;
  reg [IN_PIX*PW-1:0] cur_reg;
  reg [2*PW-1:0] left_reg;
  reg cur_last_reg;
  reg w_valid_reg;
  reg [WIN_PIX*PW-1:0] w_pix_reg;

  // Horizontal filter
  reg [3:1] hf_valid_reg;
  reg [LANES*SUM_W-1:0] hf_outer_reg;
  reg [LANES*SUM_W-1:0] hf_inner_reg;
  reg [LANES*PW-1:0] hf_centre_reg;
  reg [LANES*PARTS_W-1:0] hf_p0_reg;
  reg [LANES*PARTS_W-1:0] hf_p1_reg;
  reg [LANES*PARTS_W-1:0] hf_p2_reg;
  reg [LANES*ACC_W-1:0] hf_a_reg;
  reg [LANES*ACC_W-1:0] hf_b_reg;
  reg h_valid_reg;
  reg [LANE_W-1:0] h_data_reg;

  // Vertical scan
  reg [1:0] v_state_reg;
  reg [DIM_W-1:0] v_col_reg;
  reg [DIM_W:0] v_row_reg;
  reg [6:1] v_valid_reg;
  reg [6:1] v_eol_reg;
  reg [6:1] v_eof_reg;
  // Single-lane levels never pad
  /* verilator lint_off UNUSEDSIGNAL */
  reg [6:1] v_odd_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg v1_take_reg;
  reg v1_first_reg;
  reg v1_flush_reg;
  reg v1_odd_flush_reg;
  reg v1_bypass_reg;
  reg [ADDR_W-1:0] v1_col_reg;
  reg [LANE_W-1:0] v1_cur_reg;
  reg [TAPS*LANE_W-1:0] v2_taps_reg;
  reg [LANES*SUM_W-1:0] v3_outer_reg;
  reg [LANES*SUM_W-1:0] v3_inner_reg;
  reg [LANES*PW-1:0] v3_centre_reg;
  reg [LANES*PARTS_W-1:0] v4_p0_reg;
  reg [LANES*PARTS_W-1:0] v4_p1_reg;
  reg [LANES*PARTS_W-1:0] v4_p2_reg;
  reg [LANES*ACC_W-1:0] v5_a_reg;
  reg [LANES*ACC_W-1:0] v5_b_reg;
  reg [LANE_W-1:0] v6_data_reg;
  wire [COLUMN_W-1:0] column_rd_data;

  wire fifo_ready;
  wire [FIFO_W-1:0] fifo_data;
  // Occupancy is not needed, the ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire advance = ~v_valid_reg[6] | fifo_ready;
  wire accept = s_valid & s_ready;
  wire in_first;
  wire emit_now = accept ? have_cur_reg : (have_cur_reg & cur_last_reg);
  wire [          PW-1:0] right_pix = (accept && !(have_cur_reg && cur_last_reg)) ?
                                      s_data[0+:PW] : cur_reg[(IN_PIX-1)*PW+:PW];

  wire v_running = (v_state_reg == STATE_RUN);
  wire v_flushing = (v_state_reg == STATE_FLUSH);
  wire v_take = advance & h_valid_reg & v_running;
  wire v_issue = v_take | (advance & v_flushing);
  wire v_col_last = (v_col_reg == row_transfers - 1'b1);
  wire v_row_out = v_flushing | (~v_row_reg[0] & (v_row_reg != {(DIM_W + 1) {1'b0}}));
  wire v_odd_last = (LANES > 1) ? out_width[0] : 1'b0;

  assign s_ready = advance & h_open_reg;

  // Input column counter gives the row start
  reg [DIM_W-1:0] in_col_reg;
  assign in_first = (in_col_reg == {DIM_W{1'b0}});

  // Close the input after the last row
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      h_open_reg <= 1'b0;
      in_col_reg <= {DIM_W{1'b0}};
    end else if (start) begin
      h_open_reg <= 1'b1;
      in_col_reg <= {DIM_W{1'b0}};
    end else if (accept) begin
      in_col_reg <= s_eol ? {DIM_W{1'b0}} : in_col_reg + 1'b1;
      if (s_eof) begin
        h_open_reg <= 1'b0;
      end
    end
  end

  // Hold one transfer back until its right neighbour is known. The last
  // transfer of a row is emitted in the slot of the next row's first
  // transfer, or alone when nothing follows, so a row costs no extra cycle.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      have_cur_reg <= 1'b0;
      w_valid_reg  <= 1'b0;
    end else if (advance) begin
      w_valid_reg <= emit_now;
      if (accept) begin
        have_cur_reg <= 1'b1;
      end else if (emit_now) begin
        have_cur_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      w_pix_reg <= {right_pix, cur_reg, left_reg};
      if (accept) begin
        cur_reg      <= s_data;
        cur_last_reg <= s_eol;
        if (in_first) begin
          left_reg <= {2{s_data[0+:PW]}};
        end else begin
          left_reg <= cur_reg[(IN_PIX-2)*PW+:2*PW];
        end
      end
    end
  end

  // Radix-4 digits of a coefficient, {negate, double, single} each
  function automatic [DIGITS_W-1:0] kernel_digits;
    input [8:0] coefficient;
    reg [10:0] bits;
    reg [2:0] triple;
    integer digit;
    begin
      bits = {1'b0, coefficient, 1'b0};
      for (digit = 0; digit < DIGITS_W / 3; digit = digit + 1) begin
        triple = bits[2*digit+:3];
        kernel_digits[3*digit+2] = triple[2] & ~(triple[1] & triple[0]);
        kernel_digits[3*digit+1] = (triple == 3'b011) | (triple == 3'b100);
        kernel_digits[3*digit] = triple[1] ^ triple[0];
      end
    end
  endfunction

  // Recode the kernel once a pass, so that the multipliers take registered
  // digit selects rather than the shared coefficients
  reg [3*DIGITS_W-1:0] kernel_reg;

  always @(posedge clk) begin
    if (start) begin
      kernel_reg <= {kernel_digits({1'b0, k2}), kernel_digits({1'b0, k1}), kernel_digits(k0)};
    end
  end

  // Filter taps per lane
  genvar lane;
  genvar coef;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [PW-1:0] tap_m2 = w_pix_reg[(2*lane+0)*PW+:PW];
      wire [PW-1:0] tap_m1 = w_pix_reg[(2*lane+1)*PW+:PW];
      wire [PW-1:0] tap_0 = w_pix_reg[(2*lane+2)*PW+:PW];
      wire [PW-1:0] tap_p1 = w_pix_reg[(2*lane+3)*PW+:PW];
      wire [PW-1:0] tap_p2 = w_pix_reg[(2*lane+4)*PW+:PW];
      // The kernel sums to 256, so the rounded result fits 16 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ACC_W-1:0] h_sum = hf_a_reg[lane*ACC_W+:ACC_W] + hf_b_reg[lane*ACC_W+:ACC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [PW-1:0] v_tap0 = v2_taps_reg[0*LANE_W+lane*PW+:PW];
      wire [PW-1:0] v_tap1 = v2_taps_reg[1*LANE_W+lane*PW+:PW];
      wire [PW-1:0] v_tap2 = v2_taps_reg[2*LANE_W+lane*PW+:PW];
      wire [PW-1:0] v_tap3 = v2_taps_reg[3*LANE_W+lane*PW+:PW];
      wire [PW-1:0] v_tap4 = v2_taps_reg[4*LANE_W+lane*PW+:PW];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ACC_W-1:0] v_sum = v5_a_reg[lane*ACC_W+:ACC_W] + v5_b_reg[lane*ACC_W+:ACC_W];
      /* verilator lint_on UNUSEDSIGNAL */

      // Centre, inner and outer operands of each filter
      wire [3*SUM_W-1:0] h_operands = {
        hf_outer_reg[lane*SUM_W+:SUM_W],
        hf_inner_reg[lane*SUM_W+:SUM_W],
        1'b0,
        hf_centre_reg[lane*PW+:PW]
      };
      wire [3*SUM_W-1:0] v_operands = {
        v3_outer_reg[lane*SUM_W+:SUM_W],
        v3_inner_reg[lane*SUM_W+:SUM_W],
        1'b0,
        v3_centre_reg[lane*PW+:PW]
      };
      wire [3*PARTS_W-1:0] h_products;
      wire [3*PARTS_W-1:0] v_products;

      // Multiply by the kernel digits
      for (coef = 0; coef < 3; coef = coef + 1) begin : g_coef
        rtm_pyr_mul #(
            .DATA_W(SUM_W),
            .PART_W(ACC_W)
        ) u_h_mul (
            .data  (h_operands[coef*SUM_W+:SUM_W]),
            .digits(kernel_reg[coef*DIGITS_W+:DIGITS_W]),
            .low   (h_products[coef*PARTS_W+:ACC_W]),
            .high  (h_products[coef*PARTS_W+ACC_W+:ACC_W])
        );

        rtm_pyr_mul #(
            .DATA_W(SUM_W),
            .PART_W(ACC_W)
        ) u_v_mul (
            .data  (v_operands[coef*SUM_W+:SUM_W]),
            .digits(kernel_reg[coef*DIGITS_W+:DIGITS_W]),
            .low   (v_products[coef*PARTS_W+:ACC_W]),
            .high  (v_products[coef*PARTS_W+ACC_W+:ACC_W])
        );
      end

      // Horizontal: pair the symmetric taps, multiply, add
      always @(posedge clk) begin
        if (advance) begin
          hf_outer_reg[lane*SUM_W+:SUM_W] <= {1'b0, tap_m2} + {1'b0, tap_p2};
          hf_inner_reg[lane*SUM_W+:SUM_W] <= {1'b0, tap_m1} + {1'b0, tap_p1};
          hf_centre_reg[lane*PW+:PW] <= tap_0;
          hf_p0_reg[lane*PARTS_W+:PARTS_W] <= h_products[0*PARTS_W+:PARTS_W];
          hf_p1_reg[lane*PARTS_W+:PARTS_W] <= h_products[1*PARTS_W+:PARTS_W];
          hf_p2_reg[lane*PARTS_W+:PARTS_W] <= h_products[2*PARTS_W+:PARTS_W];
          hf_a_reg[lane*ACC_W+:ACC_W] <= hf_p0_reg[lane*PARTS_W+:ACC_W] +
                                         hf_p0_reg[lane*PARTS_W+ACC_W+:ACC_W] +
                                         hf_p1_reg[lane*PARTS_W+:ACC_W] +
                                         hf_p1_reg[lane*PARTS_W+ACC_W+:ACC_W];
          hf_b_reg[lane*ACC_W+:ACC_W] <= hf_p2_reg[lane*PARTS_W+:ACC_W] +
                                         hf_p2_reg[lane*PARTS_W+ACC_W+:ACC_W] + HALF;
          h_data_reg[lane*PW+:PW] <= h_sum[SHIFT+:PW];
        end
      end

      // Vertical: the same on five rows
      always @(posedge clk) begin
        if (advance) begin
          v3_outer_reg[lane*SUM_W+:SUM_W] <= {1'b0, v_tap0} + {1'b0, v_tap4};
          v3_inner_reg[lane*SUM_W+:SUM_W] <= {1'b0, v_tap1} + {1'b0, v_tap3};
          v3_centre_reg[lane*PW+:PW] <= v_tap2;
          v4_p0_reg[lane*PARTS_W+:PARTS_W] <= v_products[0*PARTS_W+:PARTS_W];
          v4_p1_reg[lane*PARTS_W+:PARTS_W] <= v_products[1*PARTS_W+:PARTS_W];
          v4_p2_reg[lane*PARTS_W+:PARTS_W] <= v_products[2*PARTS_W+:PARTS_W];
          v5_a_reg[lane*ACC_W+:ACC_W] <= v4_p0_reg[lane*PARTS_W+:ACC_W] +
                                         v4_p0_reg[lane*PARTS_W+ACC_W+:ACC_W] +
                                         v4_p1_reg[lane*PARTS_W+:ACC_W] +
                                         v4_p1_reg[lane*PARTS_W+ACC_W+:ACC_W];
          v5_b_reg[lane*ACC_W+:ACC_W] <= v4_p2_reg[lane*PARTS_W+:ACC_W] +
                                         v4_p2_reg[lane*PARTS_W+ACC_W+:ACC_W] + HALF;
          v6_data_reg[lane*PW+:PW] <= v_sum[SHIFT+:PW];
        end
      end
    end
  endgenerate

  // Horizontal valid bits
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hf_valid_reg <= 3'd0;
      h_valid_reg  <= 1'b0;
    end else if (advance) begin
      hf_valid_reg <= {hf_valid_reg[2:1], w_valid_reg};
      h_valid_reg  <= hf_valid_reg[3];
    end
  end

  // Scan the rows, then the flush row of the last output row
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      v_state_reg <= STATE_IDLE;
      v_col_reg   <= {DIM_W{1'b0}};
      v_row_reg   <= {(DIM_W + 1) {1'b0}};
    end else if (start) begin
      v_state_reg <= STATE_RUN;
      v_col_reg   <= {DIM_W{1'b0}};
      v_row_reg   <= {(DIM_W + 1) {1'b0}};
    end else if (v_issue) begin
      if (v_col_last) begin
        v_col_reg <= {DIM_W{1'b0}};
        if (v_flushing) begin
          v_state_reg <= STATE_IDLE;
        end else if (v_row_reg == {1'b0, height} - 1'b1) begin
          v_state_reg <= STATE_FLUSH;
          v_row_reg   <= flush_row;
        end else begin
          v_row_reg <= v_row_reg + 1'b1;
        end
      end else begin
        v_col_reg <= v_col_reg + 1'b1;
      end
    end
  end

  // Vertical valid bits and row flags
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      v_valid_reg <= 6'd0;
      v1_take_reg <= 1'b0;
    end else if (advance) begin
      v_valid_reg <= {v_valid_reg[5:1], v_issue & v_row_out};
      v1_take_reg <= v_take;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      v_eol_reg        <= {v_eol_reg[5:1], v_col_last};
      v_eof_reg        <= {v_eof_reg[5:1], v_col_last & v_flushing};
      v_odd_reg        <= {v_odd_reg[5:1], v_col_last & v_odd_last};
      v1_first_reg     <= (v_row_reg == {(DIM_W + 1) {1'b0}});
      v1_flush_reg     <= v_flushing;
      v1_odd_flush_reg <= v_flushing & height[0];
      v1_bypass_reg    <= v1_take_reg & (v1_col_reg == v_col_reg[ADDR_W-1:0]);
      v1_col_reg       <= v_col_reg[ADDR_W-1:0];
      v1_cur_reg       <= h_data_reg;
    end
  end

  // A read issued while the transfer ahead writes the same column returns the
  // old word, so take that transfer's new column from its taps instead
  wire [COLUMN_W-1:0] column = v1_bypass_reg ? v2_taps_reg[LANE_W+:COLUMN_W] : column_rd_data;
  wire [LANE_W-1:0] column_row1 = column[1*LANE_W+:LANE_W];
  wire [LANE_W-1:0] column_row2 = column[2*LANE_W+:LANE_W];
  wire [LANE_W-1:0] column_row3 = column[3*LANE_W+:LANE_W];

  // Clamp the five rows into the image. Row 0 fills every tap, and the flush
  // of an odd height repeats the last row twice.
  reg [TAPS*LANE_W-1:0] taps;
  always @(*) begin
    if (v1_first_reg) begin
      taps[0*LANE_W+:4*LANE_W] = {4{v1_cur_reg}};
    end else if (v1_odd_flush_reg) begin
      taps[0*LANE_W+:4*LANE_W] = {column_row3, column_row3, column_row2, column_row1};
    end else begin
      taps[0*LANE_W+:4*LANE_W] = column;
    end
    taps[4*LANE_W+:LANE_W] = v1_flush_reg ? column_row3 : v1_cur_reg;
  end

  // Keep the four newest rows of each column in one word, oldest lowest, and
  // write the column back shifted by the new row
  wire column_write = advance & v1_take_reg;

  rtm_ram_1r1w #(
      .DATA_W(COLUMN_W),
      .DEPTH (DEPTH)
  ) u_columns (
      .clk    (clk),
      .wr_en  (column_write),
      .wr_addr(v1_col_reg),
      .wr_data(taps[LANE_W+:COLUMN_W]),
      .rd_en  (v_issue),
      .rd_addr(v_col_reg[ADDR_W-1:0]),
      .rd_data(column_rd_data)
  );

  // Gather the five rows
  always @(posedge clk) begin
    if (advance) begin
      v2_taps_reg <= taps;
    end
  end

  // Replicate the last pixel into an unused lane, the next level reads it as
  // the clamped right border
  wire [LANE_W-1:0] out_data;
  wire [ LANES-1:0] out_mask;
  generate
    if (LANES > 1) begin : g_pad
      assign out_data = v_odd_reg[6] ? {v6_data_reg[0+:PW], v6_data_reg[0+:PW]} : v6_data_reg;
      assign out_mask = v_odd_reg[6] ? 2'b01 : 2'b11;
    end else begin : g_no_pad
      assign out_data = v6_data_reg;
      assign out_mask = 1'b1;
    end
  endgenerate

  // Decouple the stall from the output ready
  rtm_fifo #(
      .DATA_W(FIFO_W),
      .DEPTH (2)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(v_valid_reg[6]),
      .s_ready(fifo_ready),
      .s_data ({v_eof_reg[6], v_eol_reg[6], out_mask, out_data}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  assign m_data = fifo_data[0+:LANE_W];
  assign m_mask = fifo_data[LANE_W+:LANES];
  assign m_eol  = fifo_data[LANE_W+LANES];
  assign m_eof  = fifo_data[LANE_W+LANES+1];

endmodule
