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
  localparam integer PART_W = 4;
  localparam integer UPPER_LSB = 2 * PART_W;
  localparam integer UPPER_W = B_W - UPPER_LSB;
  localparam integer NEXT_W = (UPPER_W + 1) / 2;
  localparam integer TOP_W = UPPER_W - NEXT_W;
  localparam integer P_W = B_W + CW;
  localparam integer LOW_W = CW + UPPER_LSB;
  localparam integer HIGH_W = P_W - UPPER_LSB;

  reg [CW-1:0] coef_reg;
  reg [CW+PART_W-1:0] part0_reg;
  reg [CW+PART_W-1:0] part1_reg;
  reg [CW+NEXT_W-1:0] part2_reg;
  // The top bit of the signed part is never needed, the product fits one bit less
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [CW+TOP_W:0] part3_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LOW_W-1:0] low_reg;
  reg [HIGH_W-1:0] high_reg;
  reg signed [P_W-1:0] product_reg;

  wire signed [TOP_W-1:0] operand_top = operand[B_W-1:UPPER_LSB+NEXT_W];
  wire signed [CW:0] coef_signed = {1'b0, coef_reg};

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

  // Multiply two unsigned 4-bit parts, the next unsigned part and the signed
  // top bits apart
  always @(posedge clk) begin
    if (en) begin
      part0_reg <= coef_reg * operand[PART_W-1:0];
      part1_reg <= coef_reg * operand[UPPER_LSB-1:PART_W];
      part2_reg <= coef_reg * operand[UPPER_LSB+NEXT_W-1:UPPER_LSB];
      part3_reg <= coef_signed * operand_top;
    end
  end

  // Add the parts in pairs, then the pair sums
  always @(posedge clk) begin
    if (en) begin
      low_reg <= {part1_reg, {PART_W{1'b0}}} + {{PART_W{1'b0}}, part0_reg};
      high_reg <= {part3_reg[HIGH_W-NEXT_W-1:0], {NEXT_W{1'b0}}} +
          {{(HIGH_W - CW - NEXT_W) {1'b0}}, part2_reg};
      product_reg <= {high_reg, {UPPER_LSB{1'b0}}} + {{(P_W - LOW_W) {1'b0}}, low_reg};
    end
  end

endmodule
