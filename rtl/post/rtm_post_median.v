// Flow median filter, 3x3 per component

module rtm_post_median #(
    parameter integer LINE_W = 960,
    parameter integer DIM_W  = 12
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             start,
    input  wire [DIM_W-1:0] width,
    input  wire [DIM_W-1:0] height,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [     31:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [     31:0] m_data,
    output wire             m_eol,
    output wire             m_eof
);

  localparam integer CW = 16;
  localparam integer WORD_W = 2 * CW;
  localparam integer COL_W = 3 * WORD_W;
  localparam integer ADDR_W = (LINE_W > 1) ? $clog2(LINE_W) : 1;
  localparam integer OUT_W = WORD_W + 2;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_FLUSH = 2'd2;

  // Order helpers on signed components
  function automatic [CW-1:0] smin;
    input [CW-1:0] a;
    input [CW-1:0] b;
    begin
      smin = ($signed(a) < $signed(b)) ? a : b;
    end
  endfunction

  function automatic [CW-1:0] smax;
    input [CW-1:0] a;
    input [CW-1:0] b;
    begin
      smax = ($signed(a) < $signed(b)) ? b : a;
    end
  endfunction

  reg  [       1:0] state_reg;
  reg  [ DIM_W-1:0] x_reg;
  reg  [ DIM_W-1:0] y_reg;

  // Stage 1: line buffer read
  reg               s1_valid_reg;
  reg  [WORD_W-1:0] s1_cur_reg;
  reg               s1_par_reg;
  reg               s1_top_clamp_reg;
  reg               s1_flush_reg;
  reg               s1_first_reg;
  reg               s1_last_reg;
  wire [WORD_W-1:0] buf0_rd_data;
  wire [WORD_W-1:0] buf1_rd_data;

  // Stage 2: column of three rows
  reg               s2_valid_reg;
  reg  [WORD_W-1:0] s2_top_reg;
  reg  [WORD_W-1:0] s2_mid_reg;
  reg  [WORD_W-1:0] s2_bot_reg;
  reg               s2_first_reg;
  reg               s2_last_reg;
  reg               s2_lrow_reg;

  // Stages 3 and 4: column sort
  reg               s3_valid_reg;
  reg  [WORD_W-1:0] s3_a_reg;
  reg  [WORD_W-1:0] s3_b_reg;
  reg  [WORD_W-1:0] s3_c_reg;
  reg               s3_first_reg;
  reg               s3_last_reg;
  reg               s3_lrow_reg;
  reg               s4_valid_reg;
  reg  [ COL_W-1:0] s4_col_reg;
  reg               s4_first_reg;
  reg               s4_last_reg;
  reg               s4_lrow_reg;

  // Stage 5: window of three sorted columns
  reg  [ COL_W-1:0] prev1_reg;
  reg  [ COL_W-1:0] prev2_reg;
  reg               pending_reg;
  reg               pending_lrow_reg;
  reg               s5_valid_reg;
  reg  [ COL_W-1:0] s5_w0_reg;
  reg  [ COL_W-1:0] s5_w1_reg;
  reg  [ COL_W-1:0] s5_w2_reg;
  reg               s5_eol_reg;
  reg               s5_eof_reg;

  // Stages 6 to 9: median of the column orders
  reg               s6_valid_reg;
  reg  [WORD_W-1:0] s6_lo_reg;
  reg  [WORD_W-1:0] s6_hi_reg;
  reg  [WORD_W-1:0] s6_mn_reg;
  reg  [WORD_W-1:0] s6_mt_reg;
  reg               s6_eol_reg;
  reg               s6_eof_reg;
  reg               s7_valid_reg;
  reg  [WORD_W-1:0] s7_lo_reg;
  reg  [WORD_W-1:0] s7_md_reg;
  reg  [WORD_W-1:0] s7_hi_reg;
  reg               s7_eol_reg;
  reg               s7_eof_reg;
  reg               s8_valid_reg;
  reg  [WORD_W-1:0] s8_mn_reg;
  reg  [WORD_W-1:0] s8_mt_reg;
  reg               s8_eol_reg;
  reg               s8_eof_reg;
  reg               s9_valid_reg;
  reg  [WORD_W-1:0] s9_res_reg;
  reg               s9_eol_reg;
  reg               s9_eof_reg;

  wire              fifo_ready;
  wire [ OUT_W-1:0] fifo_data;

  // Occupancy is not needed, the ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire              advance = ~s9_valid_reg | fifo_ready;
  wire              running = (state_reg == STATE_RUN);
  wire              flushing = (state_reg == STATE_FLUSH);
  wire              accept = s_valid & s_ready;
  wire              issue = accept | (advance & flushing);
  wire              x_last = (x_reg == width - 1'b1);
  wire              row_out = (y_reg != {DIM_W{1'b0}}) | flushing;

  wire [WORD_W-1:0] col_mid = s1_par_reg ? buf0_rd_data : buf1_rd_data;
  wire [WORD_W-1:0] col_old = s1_par_reg ? buf1_rd_data : buf0_rd_data;
  wire [WORD_W-1:0] col_top = s1_top_clamp_reg ? col_mid : col_old;
  wire [WORD_W-1:0] col_bot = s1_flush_reg ? col_mid : s1_cur_reg;

  wire              emit_col = s4_valid_reg & ~s4_first_reg;
  wire              emit_pending = pending_reg & (~s4_valid_reg | s4_first_reg);

  // Compare-exchange nets per component
  wire [WORD_W-1:0] sort_a1;
  wire [WORD_W-1:0] sort_b1;
  wire [WORD_W-1:0] sort_b2;
  wire [WORD_W-1:0] sort_c2;
  wire [WORD_W-1:0] sort_lo;
  wire [WORD_W-1:0] sort_md;
  wire [WORD_W-1:0] win_lo;
  wire [WORD_W-1:0] win_hi;
  wire [WORD_W-1:0] win_mn;
  wire [WORD_W-1:0] win_mt;
  wire [WORD_W-1:0] win_md;
  wire [WORD_W-1:0] fin_mn;
  wire [WORD_W-1:0] fin_mt;
  wire [WORD_W-1:0] fin_res;

  genvar comp;
  generate
    for (comp = 0; comp < 2; comp = comp + 1) begin : g_comp
      localparam integer LO = comp * CW;

      // Sort each column: lo in word 0, mid in word 1, hi in word 2
      assign sort_a1[LO+:CW] = smin(s2_top_reg[LO+:CW], s2_mid_reg[LO+:CW]);
      assign sort_b1[LO+:CW] = smax(s2_top_reg[LO+:CW], s2_mid_reg[LO+:CW]);
      assign sort_b2[LO+:CW] = smin(sort_b1[LO+:CW], s2_bot_reg[LO+:CW]);
      assign sort_c2[LO+:CW] = smax(sort_b1[LO+:CW], s2_bot_reg[LO+:CW]);
      assign sort_lo[LO+:CW] = smin(s3_a_reg[LO+:CW], s3_b_reg[LO+:CW]);
      assign sort_md[LO+:CW] = smax(s3_a_reg[LO+:CW], s3_b_reg[LO+:CW]);

      // Largest low, median of mids, smallest high
      assign win_lo[LO+:CW] = smax(smax(s5_w0_reg[LO+:CW], s5_w1_reg[LO+:CW]), s5_w2_reg[LO+:CW]);
      assign win_hi[LO+:CW] = smin(
          smin(s5_w0_reg[2*WORD_W+LO+:CW], s5_w1_reg[2*WORD_W+LO+:CW]), s5_w2_reg[2*WORD_W+LO+:CW]
      );
      assign win_mn[LO+:CW] = smin(s5_w0_reg[WORD_W+LO+:CW], s5_w1_reg[WORD_W+LO+:CW]);
      assign win_mt[LO+:CW] = smin(
          smax(s5_w0_reg[WORD_W+LO+:CW], s5_w1_reg[WORD_W+LO+:CW]), s5_w2_reg[WORD_W+LO+:CW]
      );
      assign win_md[LO+:CW] = smax(s6_mn_reg[LO+:CW], s6_mt_reg[LO+:CW]);

      // Median of the three
      assign fin_mn[LO+:CW] = smin(s7_lo_reg[LO+:CW], s7_md_reg[LO+:CW]);
      assign fin_mt[LO+:CW] = smin(smax(s7_lo_reg[LO+:CW], s7_md_reg[LO+:CW]), s7_hi_reg[LO+:CW]);
      assign fin_res[LO+:CW] = smax(s8_mn_reg[LO+:CW], s8_mt_reg[LO+:CW]);
    end
  endgenerate

  assign s_ready = advance & running;

  // Line buffers, row y in buffer y mod 2
  rtm_ram_1r1w #(
      .DATA_W(WORD_W),
      .DEPTH (LINE_W)
  ) u_buf0 (
      .clk    (clk),
      .wr_en  (accept & ~y_reg[0]),
      .wr_addr(x_reg[ADDR_W-1:0]),
      .wr_data(s_data),
      .rd_en  (issue),
      .rd_addr(x_reg[ADDR_W-1:0]),
      .rd_data(buf0_rd_data)
  );

  rtm_ram_1r1w #(
      .DATA_W(WORD_W),
      .DEPTH (LINE_W)
  ) u_buf1 (
      .clk    (clk),
      .wr_en  (accept & y_reg[0]),
      .wr_addr(x_reg[ADDR_W-1:0]),
      .wr_data(s_data),
      .rd_en  (issue),
      .rd_addr(x_reg[ADDR_W-1:0]),
      .rd_data(buf1_rd_data)
  );

  // Scan the frame, then one more row to flush the last output row
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= STATE_IDLE;
      x_reg     <= {DIM_W{1'b0}};
      y_reg     <= {DIM_W{1'b0}};
    end else if (start) begin
      state_reg <= STATE_RUN;
      x_reg     <= {DIM_W{1'b0}};
      y_reg     <= {DIM_W{1'b0}};
    end else if (issue) begin
      if (x_last) begin
        x_reg <= {DIM_W{1'b0}};
        y_reg <= y_reg + 1'b1;
        if (flushing) begin
          state_reg <= STATE_IDLE;
        end else if (y_reg == height - 1'b1) begin
          state_reg <= STATE_FLUSH;
        end
      end else begin
        x_reg <= x_reg + 1'b1;
      end
    end
  end

  // Valid bits, all stages advance together
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
      s6_valid_reg <= 1'b0;
      s7_valid_reg <= 1'b0;
      s8_valid_reg <= 1'b0;
      s9_valid_reg <= 1'b0;
      pending_reg  <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= issue & row_out;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= emit_col | emit_pending;
      s6_valid_reg <= s5_valid_reg;
      s7_valid_reg <= s6_valid_reg;
      s8_valid_reg <= s7_valid_reg;
      s9_valid_reg <= s8_valid_reg;
      if (s4_valid_reg && s4_last_reg) begin
        pending_reg <= 1'b1;
      end else if (emit_pending) begin
        pending_reg <= 1'b0;
      end
    end
  end

  // Read the rows above
  always @(posedge clk) begin
    if (advance) begin
      s1_cur_reg       <= s_data;
      s1_par_reg       <= y_reg[0];
      s1_top_clamp_reg <= (y_reg == {{(DIM_W - 1) {1'b0}}, 1'b1});
      s1_flush_reg     <= flushing;
      s1_first_reg     <= (x_reg == {DIM_W{1'b0}});
      s1_last_reg      <= x_last;
    end
  end

  // Form the column, clamped at the top and bottom rows
  always @(posedge clk) begin
    if (advance) begin
      s2_top_reg   <= col_top;
      s2_mid_reg   <= col_mid;
      s2_bot_reg   <= col_bot;
      s2_first_reg <= s1_first_reg;
      s2_last_reg  <= s1_last_reg;
      s2_lrow_reg  <= s1_flush_reg;
    end
  end

  // Sort the column
  always @(posedge clk) begin
    if (advance) begin
      s3_a_reg     <= sort_a1;
      s3_b_reg     <= sort_b2;
      s3_c_reg     <= sort_c2;
      s3_first_reg <= s2_first_reg;
      s3_last_reg  <= s2_last_reg;
      s3_lrow_reg  <= s2_lrow_reg;
      s4_col_reg   <= {s3_c_reg, sort_md, sort_lo};
      s4_first_reg <= s3_first_reg;
      s4_last_reg  <= s3_last_reg;
      s4_lrow_reg  <= s3_lrow_reg;
    end
  end

  // Slide the window, clamped at the left and right columns. The last column
  // of a row is emitted in the slot of the next row's first column, or alone
  // when no column follows, so a row costs no extra cycle.
  always @(posedge clk) begin
    if (advance) begin
      if (emit_pending) begin
        s5_w0_reg  <= prev2_reg;
        s5_w1_reg  <= prev1_reg;
        s5_w2_reg  <= prev1_reg;
        s5_eol_reg <= 1'b1;
        s5_eof_reg <= pending_lrow_reg;
      end else begin
        s5_w0_reg  <= prev2_reg;
        s5_w1_reg  <= prev1_reg;
        s5_w2_reg  <= s4_col_reg;
        s5_eol_reg <= 1'b0;
        s5_eof_reg <= 1'b0;
      end
      if (s4_valid_reg) begin
        prev1_reg <= s4_col_reg;
        prev2_reg <= s4_first_reg ? s4_col_reg : prev1_reg;
        if (s4_last_reg) begin
          pending_lrow_reg <= s4_lrow_reg;
        end
      end
    end
  end

  // Reduce the window
  always @(posedge clk) begin
    if (advance) begin
      s6_lo_reg  <= win_lo;
      s6_hi_reg  <= win_hi;
      s6_mn_reg  <= win_mn;
      s6_mt_reg  <= win_mt;
      s6_eol_reg <= s5_eol_reg;
      s6_eof_reg <= s5_eof_reg;
      s7_lo_reg  <= s6_lo_reg;
      s7_md_reg  <= win_md;
      s7_hi_reg  <= s6_hi_reg;
      s7_eol_reg <= s6_eol_reg;
      s7_eof_reg <= s6_eof_reg;
      s8_mn_reg  <= fin_mn;
      s8_mt_reg  <= fin_mt;
      s8_eol_reg <= s7_eol_reg;
      s8_eof_reg <= s7_eof_reg;
      s9_res_reg <= fin_res;
      s9_eol_reg <= s8_eol_reg;
      s9_eof_reg <= s8_eof_reg;
    end
  end

  // Decouple the stall from the output ready
  rtm_fifo #(
      .DATA_W(OUT_W),
      .DEPTH (2)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s9_valid_reg),
      .s_ready(fifo_ready),
      .s_data ({s9_eof_reg, s9_eol_reg, s9_res_reg}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  assign m_data = fifo_data[WORD_W-1:0];
  assign m_eol  = fifo_data[WORD_W];
  assign m_eof  = fifo_data[WORD_W+1];

endmodule
