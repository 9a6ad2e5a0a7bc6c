// Gradient reciprocal by seed and one Newton step

module rtm_grad_recip (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        en,
    input  wire [15:0] alpha2,
    input  wire        s_valid,
    input  wire [15:0] s_ix,
    input  wire [15:0] s_iy,
    input  wire [15:0] s_it,
    input  wire        s_eol,
    input  wire        s_eof,
    output wire        m_valid,
    output wire [63:0] m_data,
    output wire        m_eol,
    output wire        m_eof
);

  localparam integer STAGES = 17;
  localparam integer GW = 16;
  localparam integer TAG_W = 3 * GW + 2;
  localparam integer D_W = 32;
  localparam integer K_W = 5;
  localparam integer X_W = 16;
  localparam integer E_W = 18;
  localparam integer M_W = 13;
  localparam integer CHECK_W = X_W + M_W + 1;
  localparam integer ALPHA_SHIFT = 10;
  localparam integer SQ_MID_LSB = 6;
  localparam integer SQ_HI_LSB = 11;
  localparam integer SQ_LO_W = GW + SQ_MID_LSB + 1;
  localparam integer SQ_MID_W = GW + SQ_HI_LSB - SQ_MID_LSB + 1;
  localparam integer SQ_HI_W = D_W - SQ_HI_LSB;

  localparam [D_W:0] E_BIAS = 33'h1_0000_4000;
  localparam [E_W+15:0] Y_HALF = 34'h0_0000_8000;
  localparam [CHECK_W-1:0] ONE = 30'h1000_0000;
  localparam [M_W-1:0] M_WRAP = 13'h1000;
  localparam [K_W-1:0] K_BIAS_HI = 5'd9;
  localparam [K_W-1:0] K_BIAS_LO = 5'd10;
  localparam [GW-1:0] R_EMPTY = 16'hFFFF;

  // Gradients and flags ride along the whole pipeline
  reg [TAG_W-1:0] tag_reg[0:STAGES-1];
  reg [STAGES-1:0] valid_reg;

  // Denominator
  reg [SQ_LO_W-1:0] sq_x_lo_reg;
  reg [SQ_MID_W-1:0] sq_x_mid_reg;
  reg [SQ_HI_W-1:0] sq_x_hi_reg;
  reg [SQ_LO_W-1:0] sq_y_lo_reg;
  reg [SQ_MID_W-1:0] sq_y_mid_reg;
  reg [SQ_HI_W-1:0] sq_y_hi_reg;
  reg [D_W-1:0] sq_x_reg;
  reg [D_W-1:0] sq_y_reg;
  reg [D_W-1:0] sum_reg;
  reg [D_W-1:0] den_reg;
  reg [D_W-1:0] den2_reg;
  reg [K_W-1:0] k_reg;
  reg empty3_reg;

  // Mantissa of the denominator and its seed
  reg [X_W-1:0] x5_reg;
  reg [K_W-1:0] k5_reg;
  reg empty5_reg;
  reg [X_W-1:0] x6_reg;
  reg [15:0] y0_reg;
  reg [K_W-1:0] k6_reg;
  reg empty6_reg;

  // Newton step
  reg [15:0] y0_7_reg;
  reg [X_W-1:0] x7_reg;
  reg [K_W-1:0] k7_reg;
  reg empty7_reg;
  reg [15:0] y0_8_reg;
  reg [X_W-1:0] x8_reg;
  reg [K_W-1:0] k8_reg;
  reg empty8_reg;
  reg [E_W-1:0] e_reg;
  reg [X_W-1:0] x9_reg;
  reg [K_W-1:0] k9_reg;
  reg empty9_reg;
  reg [X_W-1:0] x10_reg;
  reg [K_W-1:0] k10_reg;
  reg empty10_reg;
  reg [X_W-1:0] x11_reg;
  reg [K_W-1:0] k11_reg;
  reg empty11_reg;
  reg [M_W-1:0] m0_reg;
  reg [X_W-1:0] x12_reg;
  reg [K_W-1:0] k12_reg;
  reg empty12_reg;

  // Rounding correction
  reg [M_W-1:0] m0_13_reg;
  reg [M_W-1:0] m0_less_reg;
  reg [M_W-1:0] m0_more_reg;
  reg [K_W-1:0] k13_reg;
  reg empty13_reg;
  reg [M_W-1:0] m0_14_reg;
  reg [M_W-1:0] m0_less14_reg;
  reg [M_W-1:0] m0_more14_reg;
  reg [K_W-1:0] k14_reg;
  reg empty14_reg;
  reg [M_W-1:0] m0_15_reg;
  reg [M_W-1:0] m0_less15_reg;
  reg [M_W-1:0] m0_more15_reg;
  reg [K_W-1:0] k15_reg;
  reg empty15_reg;
  reg [GW-1:0] r_reg;

  wire signed [GW-1:0] ix = s_ix;
  wire signed [GW-1:0] iy = s_iy;
  wire signed [GW-SQ_HI_LSB-1:0] ix_hi = s_ix[GW-1:SQ_HI_LSB];
  wire signed [GW-SQ_HI_LSB-1:0] iy_hi = s_iy[GW-1:SQ_HI_LSB];
  wire signed [SQ_HI_LSB-SQ_MID_LSB:0] ix_mid = {1'b0, s_ix[SQ_HI_LSB-1:SQ_MID_LSB]};
  wire signed [SQ_HI_LSB-SQ_MID_LSB:0] iy_mid = {1'b0, s_iy[SQ_HI_LSB-1:SQ_MID_LSB]};
  wire signed [SQ_MID_LSB:0] ix_lo = {1'b0, s_ix[SQ_MID_LSB-1:0]};
  wire signed [SQ_MID_LSB:0] iy_lo = {1'b0, s_iy[SQ_MID_LSB-1:0]};
  wire signed [SQ_LO_W-1:0] sq_x_lo = ix * ix_lo;
  wire signed [SQ_MID_W-1:0] sq_x_mid = ix * ix_mid;
  wire signed [SQ_HI_W-1:0] sq_x_hi = ix * ix_hi;
  wire signed [SQ_LO_W-1:0] sq_y_lo = iy * iy_lo;
  wire signed [SQ_MID_W-1:0] sq_y_mid = iy * iy_mid;
  wire signed [SQ_HI_W-1:0] sq_y_hi = iy * iy_hi;
  wire [D_W-1:0] sq_x = {sq_x_hi_reg, {SQ_HI_LSB{1'b0}}} +
      {{(D_W - SQ_MID_W - SQ_MID_LSB) {sq_x_mid_reg[SQ_MID_W-1]}}, sq_x_mid_reg, {SQ_MID_LSB{1'b0}}} +
      {{(D_W - SQ_LO_W) {sq_x_lo_reg[SQ_LO_W-1]}}, sq_x_lo_reg};
  wire [D_W-1:0] sq_y = {sq_y_hi_reg, {SQ_HI_LSB{1'b0}}} +
      {{(D_W - SQ_MID_W - SQ_MID_LSB) {sq_y_mid_reg[SQ_MID_W-1]}}, sq_y_mid_reg, {SQ_MID_LSB{1'b0}}} +
      {{(D_W - SQ_LO_W) {sq_y_lo_reg[SQ_LO_W-1]}}, sq_y_lo_reg};
  wire [15:0] seed;
  // The products carry a sign bit and headroom the results do not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire [X_W+16:0] xy_product;
  wire [M_W+17:0] over_product;
  wire [M_W+17:0] under_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [E_W+15:0] y_product;
  // Rounding shifts drop the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [D_W:0] e_full = E_BIAS - {1'b0, xy_product[D_W-1:0]};
  wire [E_W+15:0] y_rounded = y_product + Y_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHECK_W-1:0] over = over_product[CHECK_W-1:0];
  wire [CHECK_W-1:0] under = under_product[CHECK_W-1:0];
  wire [X_W-1:0] x_norm;
  wire [M_W-1:0] m12 = (over < ONE) ? m0_more15_reg : (under > ONE) ? m0_less15_reg : m0_15_reg;

  // Normalize the denominator to its leading one
  reg [K_W-1:0] lead;
  integer bit_index;
  always @(*) begin
    lead = {K_W{1'b0}};
    for (bit_index = 0; bit_index < D_W; bit_index = bit_index + 1) begin
      if (den_reg[bit_index]) begin
        lead = bit_index[K_W-1:0];
      end
    end
  end

  // Bits below the mantissa are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [D_W-1:0] den_shifted = den2_reg << (~k_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  assign x_norm = den_shifted[D_W-1:D_W-X_W];

  rtm_grad_seed u_seed (
      .index(x5_reg[X_W-2-:7]),
      .seed (seed)
  );

  // First Newton product, the seed enters with the mantissa
  rtm_grad_mul #(
      .B_W(X_W + 1)
  ) u_xy_mul (
      .clk    (clk),
      .en     (en),
      .coef   (seed),
      .operand({1'b0, x6_reg}),
      .product(xy_product)
  );

  // Second Newton product, the error term reaches 17 bits
  rtm_grad_mul #(
      .B_W(E_W)
  ) u_y_mul (
      .clk    (clk),
      .en     (en),
      .coef   (y0_8_reg),
      .operand(e_reg),
      .product(y_product)
  );

  // Estimate and its lower neighbour at their half steps
  rtm_grad_mul #(
      .B_W(M_W + 2)
  ) u_over_mul (
      .clk    (clk),
      .en     (en),
      .coef   (x12_reg),
      .operand({1'b0, m0_13_reg, 1'b1}),
      .product(over_product)
  );

  rtm_grad_mul #(
      .B_W(M_W + 2)
  ) u_under_mul (
      .clk    (clk),
      .en     (en),
      .coef   (x12_reg),
      .operand({1'b0, m0_less_reg, 1'b1}),
      .product(under_product)
  );

  assign m_valid = valid_reg[STAGES-1];
  assign m_data  = {r_reg, tag_reg[STAGES-1][3*GW-1:0]};
  assign m_eol   = tag_reg[STAGES-1][3*GW];
  assign m_eof   = tag_reg[STAGES-1][3*GW+1];

  // Valid bits
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= {STAGES{1'b0}};
    end else if (en) begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid};
    end
  end

  // Carry the gradients
  integer stage;
  always @(posedge clk) begin
    if (en) begin
      tag_reg[0] <= {s_eof, s_eol, s_it, s_iy, s_ix};
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        tag_reg[stage] <= tag_reg[stage-1];
      end
    end
  end

  // Square each gradient in three parts of the second factor
  always @(posedge clk) begin
    if (en) begin
      sq_x_lo_reg  <= sq_x_lo;
      sq_x_mid_reg <= sq_x_mid;
      sq_x_hi_reg  <= sq_x_hi;
      sq_y_lo_reg  <= sq_y_lo;
      sq_y_mid_reg <= sq_y_mid;
      sq_y_hi_reg  <= sq_y_hi;
    end
  end

  // Combine the parts, add and find the leading one
  always @(posedge clk) begin
    if (en) begin
      sq_x_reg   <= sq_x;
      sq_y_reg   <= sq_y;
      sum_reg    <= sq_x_reg + sq_y_reg;
      den_reg    <= sum_reg + {6'd0, alpha2, {ALPHA_SHIFT{1'b0}}};
      den2_reg   <= den_reg;
      k_reg      <= lead;
      empty3_reg <= (den_reg == {D_W{1'b0}});
    end
  end

  // Take the mantissa and look up the seed
  always @(posedge clk) begin
    if (en) begin
      x5_reg     <= x_norm;
      k5_reg     <= k_reg;
      empty5_reg <= empty3_reg;
      x6_reg     <= x5_reg;
      y0_reg     <= seed;
      k6_reg     <= k5_reg;
      empty6_reg <= empty5_reg;
    end
  end

  // Wait for the first product, then form the error term
  always @(posedge clk) begin
    if (en) begin
      y0_7_reg   <= y0_reg;
      x7_reg     <= x6_reg;
      k7_reg     <= k6_reg;
      empty7_reg <= empty6_reg;
      y0_8_reg   <= y0_7_reg;
      x8_reg     <= x7_reg;
      k8_reg     <= k7_reg;
      empty8_reg <= empty7_reg;
      e_reg      <= e_full[D_W-:E_W];
      x9_reg     <= x8_reg;
      k9_reg     <= k8_reg;
      empty9_reg <= empty8_reg;
    end
  end

  // Wait for the second product, then round it to Q1.12
  always @(posedge clk) begin
    if (en) begin
      x10_reg     <= x9_reg;
      k10_reg     <= k9_reg;
      empty10_reg <= empty9_reg;
      x11_reg     <= x10_reg;
      k11_reg     <= k10_reg;
      empty11_reg <= empty10_reg;
      m0_reg      <= y_rounded[20+:M_W];
      x12_reg     <= x11_reg;
      k12_reg     <= k11_reg;
      empty12_reg <= empty11_reg;
    end
  end

  // Neighbours of the estimate
  always @(posedge clk) begin
    if (en) begin
      m0_13_reg   <= m0_reg;
      m0_less_reg <= m0_reg - 1'b1;
      m0_more_reg <= m0_reg + 1'b1;
      k13_reg     <= k12_reg;
      empty13_reg <= empty12_reg;
    end
  end

  // Wait for the checks of the estimate against its half steps
  always @(posedge clk) begin
    if (en) begin
      m0_14_reg     <= m0_13_reg;
      m0_less14_reg <= m0_less_reg;
      m0_more14_reg <= m0_more_reg;
      k14_reg       <= k13_reg;
      empty14_reg   <= empty13_reg;
      m0_15_reg     <= m0_14_reg;
      m0_less15_reg <= m0_less14_reg;
      m0_more15_reg <= m0_more14_reg;
      k15_reg       <= k14_reg;
      empty15_reg   <= empty14_reg;
    end
  end

  // Pack mantissa and exponent
  always @(posedge clk) begin
    if (en) begin
      if (empty15_reg) begin
        r_reg <= R_EMPTY;
      end else if (m12 == M_WRAP) begin
        r_reg <= {k15_reg - K_BIAS_LO, 11'd0};
      end else begin
        r_reg <= {k15_reg - K_BIAS_HI, m12[10:0]};
      end
    end
  end

endmodule
