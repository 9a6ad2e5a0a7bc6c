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
  reg  [ADDR_W-1:0] hold_addr_reg;
  reg  [ADDR_W-1:0] wr_addr_reg;
  reg               primed_reg;
  // verilator lint_off UNUSEDSIGNAL
  // The last slot leaves the buffer, so its part of word_reg is never read
  reg  [WORD_W-1:0] word_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [WORD_W-1:0] word_rd;
  wire [WORD_W-1:0] word_wr;

  // Walk the lag window, the write two steps behind the read
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      rd_addr_reg <= {ADDR_W{1'b0}};
      primed_reg  <= 1'b0;
    end else if (en) begin
      rd_addr_reg <= (rd_addr_reg == lag - 1'b1) ? {ADDR_W{1'b0}} : rd_addr_reg + 1'b1;
      primed_reg  <= 1'b1;
    end
  end

  // Write the first record of a pass at the last address of the window.
  // The word register delays every read by one step, so the record must be
  // read one step before the walk wraps to leave the register on time.
  always @(posedge clk) begin
    if (en) begin
      hold_addr_reg <= rd_addr_reg;
      wr_addr_reg   <= primed_reg ? hold_addr_reg : lag - 1'b1;
    end
  end

  // Register the read word for the write-back. The macro-select mux makes
  // the read data late, and the extra step moves the write by one step as
  // well, so slot k still holds the record that entered k + 1 lags earlier.
  always @(posedge clk) begin
    if (en) begin
      word_reg <= word_rd;
    end
  end

  // Shift every record one slot on and insert the new one in slot 0
  generate
    if (STAGES > 1) begin : g_shift
      assign word_wr = {word_reg[WORD_W-65:0], g_new};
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

  // Hand the read data to the stages unregistered. Every stage registers its
  // slot on the same enable as word_reg, so that its multipliers start from a
  // register of its own rather than from a port.
  assign slots = word_rd;

endmodule
