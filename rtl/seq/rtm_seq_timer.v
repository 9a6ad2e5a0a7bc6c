// Sequencer pass length

module rtm_seq_timer (
    input wire clk,
    input wire rst_n,

    input  wire        pass_begin,
    input  wire        hold,
    input  wire        restart,
    input  wire        solve_end,
    input  wire        final_end,
    output wire [31:0] solve_cycles
);

  reg [31:0] pass_cycles_reg;
  reg [31:0] solve_cycles_reg;

  // Measure pass lengths, SOLVE passes for the deadline. Stop the count while
  // the job is preempted or copies its image, which can happen between stripes.
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_cycles_reg  <= 32'd0;
      solve_cycles_reg <= 32'd0;
    end else begin
      if (pass_begin) begin
        pass_cycles_reg <= 32'd1;
      end else if (!hold && pass_cycles_reg != 32'hFFFF_FFFF) begin
        pass_cycles_reg <= pass_cycles_reg + 32'd1;
      end
      if (restart) begin
        solve_cycles_reg <= 32'd0;
      end else if (solve_end) begin
        solve_cycles_reg <= pass_cycles_reg;
      end else if (final_end) begin
        solve_cycles_reg <= 32'd0;
      end
    end
  end

  assign solve_cycles = solve_cycles_reg;

endmodule
