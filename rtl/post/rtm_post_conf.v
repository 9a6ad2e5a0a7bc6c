// Flow confidence from the brightness-constancy residual

module rtm_post_conf (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire [15:0] gain,
    input  wire        zero,
    input  wire        s_valid,
    output wire        s_ready,
    input  wire [31:0] s_du,
    // The reciprocal field is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] s_g,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_eol,
    input  wire        s_eof,
    output wire        m_valid,
    input  wire        m_ready,
    output wire [ 7:0] m_data,
    output wire        m_eol,
    output wire        m_eof
);

  localparam integer CW = 16;
  localparam integer PROD_W = 2 * CW;
  localparam integer DOT_W = PROD_W + 1;
  localparam integer RES_SHIFT = 11;
  localparam integer TERM_W = DOT_W + 1;
  localparam integer RES_W = TERM_W - RES_SHIFT;
  localparam integer CAP_W = 22;
  localparam integer HALF_W = CAP_W / 2;
  localparam integer PART_W = HALF_W + CW;
  localparam integer SUM_W = HALF_W + HALF_W + 6;
  localparam integer GAIN_SHIFT = 13;
  localparam integer OUT_W = 8 + 2;

  localparam [CAP_W-1:0] CAP = 22'h20_0000;
  localparam [RES_SHIFT-1:0] RES_HALF = 11'h400;
  localparam [SUM_W-1:0] GAIN_HALF = 28'h000_1000;
  localparam [7:0] CONF_MAX = 8'd255;

  // Stage 0: registered inputs
  reg c0_valid_reg;
  reg signed [CW-1:0] c0_ix_reg;
  reg signed [CW-1:0] c0_iy_reg;
  reg signed [CW-1:0] c0_it_reg;
  reg signed [CW-1:0] c0_du_reg;
  reg signed [CW-1:0] c0_dv_reg;
  reg c0_eol_reg;
  reg c0_eof_reg;

  // Stage 1: products
  reg c1_valid_reg;
  reg signed [PROD_W-1:0] c1_pu_reg;
  reg signed [PROD_W-1:0] c1_pv_reg;
  reg signed [CW-1:0] c1_it_reg;
  reg c1_eol_reg;
  reg c1_eof_reg;

  // Stage 2: dot product
  reg c2_valid_reg;
  reg signed [DOT_W-1:0] c2_dot_reg;
  reg signed [CW-1:0] c2_it_reg;
  reg c2_eol_reg;
  reg c2_eof_reg;

  // Stage 3: residual
  reg c3_valid_reg;
  reg signed [RES_W-1:0] c3_res_reg;
  reg c3_eol_reg;
  reg c3_eof_reg;

  // Stage 4: magnitude
  reg c4_valid_reg;
  reg [CAP_W-1:0] c4_mag_reg;
  reg c4_eol_reg;
  reg c4_eof_reg;

  // Stage 5: gain products
  reg c5_valid_reg;
  reg [PART_W-1:0] c5_hi_reg;
  reg [PART_W-1:0] c5_lo_reg;
  reg c5_eol_reg;
  reg c5_eof_reg;

  // Stage 6: scaled residual
  reg c6_valid_reg;
  reg c6_sat_reg;
  reg [SUM_W-1:0] c6_sum_reg;
  reg c6_eol_reg;
  reg c6_eof_reg;

  // Stage 7: confidence byte
  reg c7_valid_reg;
  reg [7:0] c7_conf_reg;
  reg c7_eol_reg;
  reg c7_eof_reg;

  wire fifo_ready;
  wire [OUT_W-1:0] fifo_data;

  // Occupancy is not needed, the ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire advance = ~c7_valid_reg | fifo_ready;
  wire accept = s_valid & s_ready;

  wire signed [CW-1:0] in_ix = s_g[0+:CW];
  wire signed [CW-1:0] in_iy = s_g[CW+:CW];
  wire signed [CW-1:0] in_it = s_g[2*CW+:CW];
  wire signed [CW-1:0] in_du = s_du[0+:CW];
  wire signed [CW-1:0] in_dv = s_du[CW+:CW];

  wire signed [TERM_W-1:0] it_term = {
    {(TERM_W - CW - RES_SHIFT) {c2_it_reg[CW-1]}}, c2_it_reg, RES_HALF
  };
  // Low bits fall away in the rounding shifts
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TERM_W-1:0] res_full = {c2_dot_reg[DOT_W-1], c2_dot_reg} + it_term;
  wire [RES_W-1:0] res_neg = -c3_res_reg;
  wire [RES_W-1:0] res_abs = c3_res_reg[RES_W-1] ? res_neg : c3_res_reg;
  wire        [ SUM_W-1:0] scaled = {6'd0, c5_hi_reg[HALF_W-1:0], {HALF_W{1'b0}}} + {{(SUM_W - PART_W) {1'b0}}, c5_lo_reg};
  wire [SUM_W-1:0] rounded = c6_sum_reg + GAIN_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-GAIN_SHIFT-1:0] level = rounded[SUM_W-1:GAIN_SHIFT];

  assign s_ready = advance;

  // Valid bits, all stages advance together
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      c0_valid_reg <= 1'b0;
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
      c3_valid_reg <= 1'b0;
      c4_valid_reg <= 1'b0;
      c5_valid_reg <= 1'b0;
      c6_valid_reg <= 1'b0;
      c7_valid_reg <= 1'b0;
    end else if (advance) begin
      c0_valid_reg <= accept;
      c1_valid_reg <= c0_valid_reg;
      c2_valid_reg <= c1_valid_reg;
      c3_valid_reg <= c2_valid_reg;
      c4_valid_reg <= c3_valid_reg;
      c5_valid_reg <= c4_valid_reg;
      c6_valid_reg <= c5_valid_reg;
      c7_valid_reg <= c6_valid_reg;
    end
  end

  // Register the record fields. The record arrives late from the port, so
  // it must not feed the multipliers directly.
  always @(posedge clk) begin
    if (advance) begin
      c0_ix_reg  <= in_ix;
      c0_iy_reg  <= in_iy;
      c0_it_reg  <= in_it;
      c0_du_reg  <= in_du;
      c0_dv_reg  <= in_dv;
      c0_eol_reg <= s_eol;
      c0_eof_reg <= s_eof;
    end
  end

  // Multiply gradients by the residual flow
  always @(posedge clk) begin
    if (advance) begin
      c1_pu_reg  <= c0_ix_reg * c0_du_reg;
      c1_pv_reg  <= c0_iy_reg * c0_dv_reg;
      c1_it_reg  <= c0_it_reg;
      c1_eol_reg <= c0_eol_reg;
      c1_eof_reg <= c0_eof_reg;
    end
  end

  // Add the products
  always @(posedge clk) begin
    if (advance) begin
      c2_dot_reg <= {c1_pu_reg[PROD_W-1], c1_pu_reg} + {c1_pv_reg[PROD_W-1], c1_pv_reg};
      c2_it_reg  <= c1_it_reg;
      c2_eol_reg <= c1_eol_reg;
      c2_eof_reg <= c1_eof_reg;
    end
  end

  // Add the temporal term and round to Q18.5
  always @(posedge clk) begin
    if (advance) begin
      c3_res_reg <= res_full[TERM_W-1:RES_SHIFT];
      c3_eol_reg <= c2_eol_reg;
      c3_eof_reg <= c2_eof_reg;
    end
  end

  // Take the magnitude. Any magnitude from 2^21 up saturates the byte for a
  // nonzero gain, so it is capped there to keep the gain product narrow.
  always @(posedge clk) begin
    if (advance) begin
      c4_mag_reg <= (res_abs >= {{(RES_W - CAP_W) {1'b0}}, CAP}) ? CAP : res_abs[CAP_W-1:0];
      c4_eol_reg <= c3_eol_reg;
      c4_eof_reg <= c3_eof_reg;
    end
  end

  // Multiply by the gain in two halves
  always @(posedge clk) begin
    if (advance) begin
      c5_hi_reg  <= c4_mag_reg[HALF_W+:HALF_W] * gain;
      c5_lo_reg  <= c4_mag_reg[0+:HALF_W] * gain;
      c5_eol_reg <= c4_eol_reg;
      c5_eof_reg <= c4_eof_reg;
    end
  end

  // Combine the halves, a high half from 2^10 up saturates
  always @(posedge clk) begin
    if (advance) begin
      c6_sat_reg <= (c5_hi_reg[PART_W-1:HALF_W-1] != {(PART_W - HALF_W + 1) {1'b0}});
      c6_sum_reg <= scaled;
      c6_eol_reg <= c5_eol_reg;
      c6_eof_reg <= c5_eof_reg;
    end
  end

  // Round, clamp and invert
  always @(posedge clk) begin
    if (advance) begin
      if (zero || c6_sat_reg || level > {{(SUM_W - GAIN_SHIFT - 8) {1'b0}}, CONF_MAX}) begin
        c7_conf_reg <= 8'd0;
      end else begin
        c7_conf_reg <= CONF_MAX - level[7:0];
      end
      c7_eol_reg <= c6_eol_reg;
      c7_eof_reg <= c6_eof_reg;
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
      .s_valid(c7_valid_reg),
      .s_ready(fifo_ready),
      .s_data ({c7_eof_reg, c7_eol_reg, c7_conf_reg}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (fifo_data),
      .count  (fifo_count)
  );

  assign m_data = fifo_data[7:0];
  assign m_eol  = fifo_data[8];
  assign m_eof  = fifo_data[9];

endmodule
