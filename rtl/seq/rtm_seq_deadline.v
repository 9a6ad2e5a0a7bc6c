// Sequencer deadline sum

module rtm_seq_deadline (
    input wire clk,

    // Steps, one a clock
    input wire pick,
    input wire add_first,
    input wire add_zero,
    input wire add_elapsed,
    input wire add_reserve,

    // Terms of the planned pass
    input wire [31:0] nominal,
    input wire [31:0] measured,
    input wire [31:0] rest,
    input wire [31:0] zero_below,
    input wire [31:0] elapsed,
    input wire [31:0] reserve,
    input wire [31:0] budget,

    output wire refused
);

  localparam integer SUM_W = 34;
  localparam integer PAD_W = SUM_W - 32;

  reg [31:0] nominal_reg;
  reg [31:0] measured_reg;
  reg [31:0] rest_reg;
  reg [31:0] zero_reg;
  reg [31:0] reserve_reg;
  reg [SUM_W-1:0] sum_reg;

  // Add the terms one per clock
  always @(posedge clk) begin
    if (pick) begin
      nominal_reg  <= nominal;
      measured_reg <= measured;
      rest_reg     <= rest;
      zero_reg     <= zero_below;
      reserve_reg  <= reserve;
    end
    if (add_first) begin
      sum_reg <= {{PAD_W{1'b0}}, rest_reg} +
                 {{PAD_W{1'b0}}, (measured_reg > nominal_reg) ? measured_reg : nominal_reg};
    end else if (add_zero) begin
      sum_reg <= sum_reg + {{PAD_W{1'b0}}, zero_reg};
    end else if (add_elapsed) begin
      sum_reg <= sum_reg + {{PAD_W{1'b0}}, elapsed};
    end else if (add_reserve) begin
      sum_reg <= sum_reg + {{PAD_W{1'b0}}, reserve_reg};
    end
  end

  assign refused = (sum_reg > {{PAD_W{1'b0}}, budget});

endmodule
