// Shared gradient delay buffer of the solver chain

module rtm_iter_gdelay #(
    parameter integer STAGES = 32,
    parameter integer DEPTH  = 977,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire rst_n,
    input wire restart,
    input wire en,

    input wire [ADDR_W-1:0] lag,
    input wire [      63:0] g_new,

    output wire [STAGES*64-1:0] slots
);

  localparam integer WORD_W = STAGES * 64;

  reg  [ADDR_W-1:0] rd_addr_reg;
  reg  [ADDR_W-1:0] wr_addr_reg;
  reg               primed_reg;
  wire [WORD_W-1:0] word_rd;
  wire [WORD_W-1:0] word_wr;

  // Walk the lag window, the write one step behind the read
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      rd_addr_reg <= {ADDR_W{1'b0}};
      primed_reg  <= 1'b0;
    end else if (en) begin
      rd_addr_reg <= (rd_addr_reg == lag - 1'b1) ? {ADDR_W{1'b0}} : rd_addr_reg + 1'b1;
      primed_reg  <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      wr_addr_reg <= rd_addr_reg;
    end
  end

  // Shift every record one slot on and insert the new one in slot 0
  generate
    if (STAGES > 1) begin : g_shift
      assign word_wr = {word_rd[WORD_W-65:0], g_new};
    end else begin : g_single
      assign word_wr = g_new;
    end
  endgenerate

  rtm_ram_1r1w #(
      .DATA_W(WORD_W),
      .DEPTH (DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (en & primed_reg),
      .wr_addr(wr_addr_reg),
      .wr_data(word_wr),
      .rd_en  (en),
      .rd_addr(rd_addr_reg),
      .rd_data(word_rd)
  );

  assign slots = word_rd;

endmodule
