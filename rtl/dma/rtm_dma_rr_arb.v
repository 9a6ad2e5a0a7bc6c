// Round-robin arbiter

module rtm_dma_rr_arb #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         take,
    output wire [N-1:0] grant
);

  reg  [N-1:0] above_reg;

  wire [N-1:0] masked = req & above_reg;
  wire [N-1:0] pick = (masked != {N{1'b0}}) ? masked : req;

  // Keep the lowest requester of the chosen set
  assign grant = pick & (~pick + 1'b1);

  // Favour channels above the last winner
  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b0}};
    end else if (take && grant != {N{1'b0}}) begin
      above_reg <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
