// Kernel product from radix-4 digits, in two parts

module rtm_pyr_mul #(
    parameter integer DATA_W = 17,
    parameter integer PART_W = 27
) (
    input  wire [DATA_W-1:0] data,
    // Five digits of {negate, double, single}
    input  wire [      14:0] digits,
    output reg  [PART_W-1:0] low,
    output reg  [PART_W-1:0] high
);

  localparam integer DIGITS = 5;
  localparam integer LOW_DIGITS = 3;

  integer              digit;
  reg     [PART_W-1:0] magnitude;
  reg     [PART_W-1:0] term;
  reg     [PART_W-1:0] low_negatives;
  reg     [PART_W-1:0] high_negatives;

  // Sum the signed multiples of the data, a negated term adds its one at the
  // end. The parts wrap modulo 2^PART_W and only their sum is the product, so
  // the adder tree is split over two register stages.
  always @(*) begin
    low            = {PART_W{1'b0}};
    high           = {PART_W{1'b0}};
    low_negatives  = {PART_W{1'b0}};
    high_negatives = {PART_W{1'b0}};
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      magnitude = {PART_W{1'b0}};
      if (digits[3*digit+1]) begin
        magnitude[DATA_W:0] = {data, 1'b0};
      end else if (digits[3*digit]) begin
        magnitude[DATA_W:0] = {1'b0, data};
      end
      term = (magnitude ^ {PART_W{digits[3*digit+2]}}) << (2 * digit);
      if (digit < LOW_DIGITS) begin
        low = low + term;
        low_negatives[2*digit] = digits[3*digit+2];
      end else begin
        high = high + term;
        high_negatives[2*digit] = digits[3*digit+2];
      end
    end
    low  = low + low_negatives;
    high = high + high_negatives;
  end

endmodule
