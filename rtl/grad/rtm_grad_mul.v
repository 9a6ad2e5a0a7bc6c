// Coefficient multiply in two stages

module rtm_grad_mul #(
    parameter integer B_W = 18
) (
    input  wire                   clk,
    input  wire                   en,
    input  wire        [    15:0] coef,
    input  wire signed [ B_W-1:0] operand,
    output wire signed [B_W+15:0] product
);

  localparam integer CW = 16;
  localparam integer LO_W = 8;
  localparam integer HI_W = B_W - LO_W;
  localparam integer P_W = B_W + CW;

  reg         [CW+LO_W-1:0] lo_reg;
  // The top bit of the signed product is never needed, the product fits one bit less
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [  CW+HI_W:0] hi_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [    P_W-1:0] product_reg;

  wire signed [   HI_W-1:0] operand_hi = operand[B_W-1:LO_W];
  wire signed [       CW:0] coef_signed = {1'b0, coef};

  assign product = product_reg;

  // Multiply the low byte and the signed upper bits apart. The operand is
  // split at bit 8 so that neither product is a full 16x16 array.
  always @(posedge clk) begin
    if (en) begin
      lo_reg <= coef * operand[LO_W-1:0];
      hi_reg <= coef_signed * operand_hi;
    end
  end

  // Combine the partial products
  always @(posedge clk) begin
    if (en) begin
      product_reg <= {hi_reg[P_W-LO_W-1:0], {LO_W{1'b0}}} + {{(P_W - CW - LO_W) {1'b0}}, lo_reg};
    end
  end

endmodule
