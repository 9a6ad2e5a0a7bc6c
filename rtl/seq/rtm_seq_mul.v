// Sequential shift-add multiplier

module rtm_seq_mul #(
    parameter integer A_W = 16,
    parameter integer B_W = 32
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire               busy,
    output wire [A_W+B_W-1:0] product
);

  localparam integer STEP_W = $clog2(B_W + 1);

  reg [A_W+B_W-1:0] acc_reg;
  reg [A_W-1:0] a_reg;
  reg [STEP_W-1:0] step_reg;

  // Add the multiplicand into the top of the accumulator when bit 0 is set
  wire [        A_W:0] top_sum = {1'b0, acc_reg[A_W+B_W-1:B_W]} + (acc_reg[0] ? {1'b0, a_reg} : {(A_W + 1) {1'b0}});

  // Step one multiplier bit a clock
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= {STEP_W{1'b0}};
    end else if (start) begin
      step_reg <= B_W[STEP_W-1:0];
    end else if (step_reg != {STEP_W{1'b0}}) begin
      step_reg <= step_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      acc_reg <= {{A_W{1'b0}}, b};
      a_reg   <= a;
    end else if (step_reg != {STEP_W{1'b0}}) begin
      acc_reg <= {top_sum, acc_reg[B_W-1:1]};
    end
  end

  assign busy    = (step_reg != {STEP_W{1'b0}});
  assign product = acc_reg;

endmodule
