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

  // Stages of the steps, counted from the squares at 0
  localparam integer MUL_STAGES = 3;
  localparam integer SEED_STAGE = 6;
  localparam integer E_STAGE = SEED_STAGE + MUL_STAGES + 1;
  localparam integer M0_STAGE = E_STAGE + MUL_STAGES + 1;
  localparam integer CHECK_STAGE = M0_STAGE + MUL_STAGES + 1;
  localparam integer STAGES = CHECK_STAGE + 2;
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
  reg [SQ_LO_W:0] sq_lo_reg;
  reg [SQ_MID_W:0] sq_mid_reg;
  reg [SQ_HI_W-1:0] sq_hi_reg;
  reg [D_W-1:0] den_low_reg;
  reg [D_W-1:0] den_high_reg;
  reg [D_W-1:0] den_reg;
  reg [D_W-1:0] den2_reg;
  reg [K_W-1:0] k_reg;
  reg empty4_reg;

  // Mantissa of the denominator and its seed
  reg [X_W-1:0] x5_reg;
  reg [K_W-1:0] k5_reg;
  reg empty5_reg;
  reg [X_W-1:0] x6_reg;
  reg [15:0] y0_reg;
  reg [K_W-1:0] k6_reg;
  reg empty6_reg;

  // Newton step, the values wait for the products
  reg [15:0] y0_pipe[SEED_STAGE+1:E_STAGE-1];
  reg [X_W-1:0] x_pipe[SEED_STAGE+1:M0_STAGE];
  reg [K_W-1:0] k_pipe[SEED_STAGE+1:CHECK_STAGE];
  reg [CHECK_STAGE:SEED_STAGE+1] empty_pipe;
  reg [E_W-1:0] e_reg;
  reg [M_W-1:0] m0_reg;

  // Rounding correction
  reg [M_W-1:0] m0_pipe[M0_STAGE+1:CHECK_STAGE];
  reg [M_W-1:0] m0_less_pipe[M0_STAGE+1:CHECK_STAGE];
  reg [M_W-1:0] m0_more_pipe[M0_STAGE+1:CHECK_STAGE];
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
  wire [M_W-1:0] m12 = (over < ONE) ? m0_more_pipe[CHECK_STAGE] :
      (under > ONE) ? m0_less_pipe[CHECK_STAGE] : m0_pipe[CHECK_STAGE];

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
      .coef   (y0_pipe[E_STAGE-1]),
      .operand(e_reg),
      .product(y_product)
  );

  // Estimate and its lower neighbour at their half steps
  rtm_grad_mul #(
      .B_W(M_W + 2)
  ) u_over_mul (
      .clk    (clk),
      .en     (en),
      .coef   (x_pipe[M0_STAGE]),
      .operand({1'b0, m0_pipe[M0_STAGE+1], 1'b1}),
      .product(over_product)
  );

  rtm_grad_mul #(
      .B_W(M_W + 2)
  ) u_under_mul (
      .clk    (clk),
      .en     (en),
      .coef   (x_pipe[M0_STAGE]),
      .operand({1'b0, m0_less_pipe[M0_STAGE+1], 1'b1}),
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

  // Add the parts of the two squares and alpha2, one adder a stage. The sums
  // wrap at 32 bits, which the denominator never exceeds.
  always @(posedge clk) begin
    if (en) begin
      sq_lo_reg <= {sq_x_lo_reg[SQ_LO_W-1], sq_x_lo_reg} + {sq_y_lo_reg[SQ_LO_W-1], sq_y_lo_reg};
      sq_mid_reg <= {sq_x_mid_reg[SQ_MID_W-1], sq_x_mid_reg} +
          {sq_y_mid_reg[SQ_MID_W-1], sq_y_mid_reg};
      sq_hi_reg <= sq_x_hi_reg + sq_y_hi_reg;
      den_low_reg <= {{(D_W - SQ_MID_W - 1 - SQ_MID_LSB) {sq_mid_reg[SQ_MID_W]}}, sq_mid_reg,
                      {SQ_MID_LSB{1'b0}}} + {{(D_W - SQ_LO_W - 1) {sq_lo_reg[SQ_LO_W]}}, sq_lo_reg};
      den_high_reg <= {sq_hi_reg, {SQ_HI_LSB{1'b0}}} + {6'd0, alpha2, {ALPHA_SHIFT{1'b0}}};
      den_reg <= den_low_reg + den_high_reg;
    end
  end

  // Find the leading one
  always @(posedge clk) begin
    if (en) begin
      den2_reg   <= den_reg;
      k_reg      <= lead;
      empty4_reg <= (den_reg == {D_W{1'b0}});
    end
  end

  // Take the mantissa and look up the seed
  always @(posedge clk) begin
    if (en) begin
      x5_reg     <= x_norm;
      k5_reg     <= k_reg;
      empty5_reg <= empty4_reg;
      x6_reg     <= x5_reg;
      y0_reg     <= seed;
      k6_reg     <= k5_reg;
      empty6_reg <= empty5_reg;
    end
  end

  // Carry the mantissa, seed, exponent and empty flag to their use
  always @(posedge clk) begin
    if (en) begin
      y0_pipe[SEED_STAGE+1] <= y0_reg;
      x_pipe[SEED_STAGE+1] <= x6_reg;
      k_pipe[SEED_STAGE+1] <= k6_reg;
      empty_pipe[SEED_STAGE+1] <= empty6_reg;
      for (stage = SEED_STAGE + 2; stage < E_STAGE; stage = stage + 1) begin
        y0_pipe[stage] <= y0_pipe[stage-1];
      end
      for (stage = SEED_STAGE + 2; stage <= M0_STAGE; stage = stage + 1) begin
        x_pipe[stage] <= x_pipe[stage-1];
      end
      for (stage = SEED_STAGE + 2; stage <= CHECK_STAGE; stage = stage + 1) begin
        k_pipe[stage] <= k_pipe[stage-1];
        empty_pipe[stage] <= empty_pipe[stage-1];
      end
    end
  end

  // Form the error term, then round the second product to Q1.12
  always @(posedge clk) begin
    if (en) begin
      e_reg  <= e_full[D_W-:E_W];
      m0_reg <= y_rounded[20+:M_W];
    end
  end

  // Neighbours of the estimate, carried to the checks against its half steps
  always @(posedge clk) begin
    if (en) begin
      m0_pipe[M0_STAGE+1] <= m0_reg;
      m0_less_pipe[M0_STAGE+1] <= m0_reg - 1'b1;
      m0_more_pipe[M0_STAGE+1] <= m0_reg + 1'b1;
      for (stage = M0_STAGE + 2; stage <= CHECK_STAGE; stage = stage + 1) begin
        m0_pipe[stage] <= m0_pipe[stage-1];
        m0_less_pipe[stage] <= m0_less_pipe[stage-1];
        m0_more_pipe[stage] <= m0_more_pipe[stage-1];
      end
    end
  end

  // Pack mantissa and exponent
  always @(posedge clk) begin
    if (en) begin
      if (empty_pipe[CHECK_STAGE]) begin
        r_reg <= R_EMPTY;
      end else if (m12 == M_WRAP) begin
        r_reg <= {k_pipe[CHECK_STAGE] - K_BIAS_LO, 11'd0};
      end else begin
        r_reg <= {k_pipe[CHECK_STAGE] - K_BIAS_HI, m12[10:0]};
      end
    end
  end

endmodule
