// Kernel product from radix-4 digits

module rtm_pyr_mul #(
    parameter integer DATA_W = 17,
    parameter integer PROD_W = 26
) (
    input  wire [DATA_W-1:0] data,
    // Five digits of {negate, double, single}
    input  wire [      14:0] digits,
    output reg  [PROD_W-1:0] product
);

  localparam integer DIGITS = 5;

  integer              digit;
  reg     [PROD_W-1:0] magnitude;
  reg     [PROD_W-1:0] negatives;

  // Sum the signed multiples of the data, a negated term adds its one at the end
  always @(*) begin
    product   = {PROD_W{1'b0}};
    negatives = {PROD_W{1'b0}};
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      magnitude = {PROD_W{1'b0}};
      if (digits[3*digit+1]) begin
        magnitude[DATA_W:0] = {data, 1'b0};
      end else if (digits[3*digit]) begin
        magnitude[DATA_W:0] = {1'b0, data};
      end
      product = product + ((magnitude ^ {PROD_W{digits[3*digit+2]}}) << (2 * digit));
      negatives[2*digit] = digits[3*digit+2];
    end
    product = product + negatives;
  end

endmodule
