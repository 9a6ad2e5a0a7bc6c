// Scratchpad bank arbiter

module rtm_spad_arb #(
    parameter integer N = 10
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    output wire [N-1:0] grant
);

  reg  [N-1:0] above_reg;

  wire [N-1:0] masked = req & above_reg;
  wire [N-1:0] pick = (masked != {N{1'b0}}) ? masked : req;

  // Keep the lowest requester of the chosen set
  assign grant = pick & (~pick + 1'b1);

  // Favour requesters above the last winner
  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b0}};
    end else if (grant != {N{1'b0}}) begin
      above_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
