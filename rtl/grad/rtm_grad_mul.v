// Coefficient multiply in three stages

module rtm_grad_mul #(
    parameter integer B_W = 18
) (
    input  wire                   clk,
    input  wire                   en,
    // One stage ahead of the operand
    input  wire        [    15:0] coef,
    input  wire signed [ B_W-1:0] operand,
    output wire signed [B_W+15:0] product
);

  localparam integer CW = 16;
  localparam integer PART_W = 6;
  localparam integer HI_LSB = 2 * PART_W;
  localparam integer HI_W = B_W - HI_LSB;
  localparam integer P_W = B_W + CW;
  localparam integer LOW_W = CW + HI_LSB;

  reg         [        CW-1:0] coef_reg;
  reg         [ CW+PART_W-1:0] lo_reg;
  reg         [ CW+PART_W-1:0] mid_reg;
  // The top bit of the signed product is never needed, the product fits one bit less
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [     CW+HI_W:0] hi_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [     LOW_W-1:0] low_reg;
  reg         [P_W-HI_LSB-1:0] high_reg;
  reg signed  [       P_W-1:0] product_reg;

  wire signed [      HI_W-1:0] operand_hi = operand[B_W-1:HI_LSB];
  wire signed [          CW:0] coef_signed = {1'b0, coef_reg};

  assign product = product_reg;

  // Register the coefficient next to the partial products. The copies of a
  // shared coefficient are kept apart, because one merged register would
  // drive every multiplier of the unit and need a deep buffer tree.
  (* keep *)
  always @(posedge clk) begin
    if (en) begin
      coef_reg <= coef;
    end
  end

  // Multiply two unsigned parts and the signed upper bits apart
  always @(posedge clk) begin
    if (en) begin
      lo_reg  <= coef_reg * operand[PART_W-1:0];
      mid_reg <= coef_reg * operand[HI_LSB-1:PART_W];
      hi_reg  <= coef_signed * operand_hi;
    end
  end

  // Add the unsigned parts, then the upper part, one adder a stage
  always @(posedge clk) begin
    if (en) begin
      low_reg <= {mid_reg, {PART_W{1'b0}}} + {{PART_W{1'b0}}, lo_reg};
      high_reg <= hi_reg[P_W-HI_LSB-1:0];
      product_reg <= {high_reg, {HI_LSB{1'b0}}} + {{(P_W - LOW_W) {1'b0}}, low_reg};
    end
  end

endmodule
