// Bank arbiter proof harness

module rtm_spad_arb_fv #(
    parameter integer N = 10
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req
);

  localparam integer WAIT_W = 4;

  wire [N-1:0] grant;

  rtm_spad_arb #(
      .N(N)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .grant(grant)
  );

  // Start in reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Hold a refused request, as the requesters must
  reg [N-1:0] refused_reg;
  always @(posedge clk) refused_reg <= rst_n ? (req & ~grant) : {N{1'b0}};
  always @(*) begin
    if (rst_n) assume ((req & refused_reg) == refused_reg);
  end

  // Count the cycles each request has been refused
  reg [WAIT_W-1:0] wait_reg[0:N-1];
  integer index;
  always @(posedge clk) begin
    for (index = 0; index < N; index = index + 1) begin
      if (!rst_n || !req[index] || grant[index]) begin
        wait_reg[index] <= {WAIT_W{1'b0}};
      end else if (wait_reg[index] != {WAIT_W{1'b1}}) begin
        wait_reg[index] <= wait_reg[index] + 1'b1;
      end
    end
  end

  // Grant one requester whenever any asks, and only one that asks
  always @(*) begin
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      assert ((grant & ~req) == {N{1'b0}});
      assert ((req == {N{1'b0}}) || (grant != {N{1'b0}}));
    end
  end

  // Refuse a held request at most N - 1 times
  genvar r;
  generate
    for (r = 0; r < N; r = r + 1) begin : g_fair
      always @(*) begin
        if (rst_n && req[r] && !grant[r]) assert ({{(32 - WAIT_W) {1'b0}}, wait_reg[r]} < N - 1);
      end
    end
  endgenerate

  // Reach the bound, so that it is tight
  always @(*) begin
    if (rst_n) cover ({{(32 - WAIT_W) {1'b0}}, wait_reg[N-1]} == N - 1 && grant[N-1]);
  end

endmodule
