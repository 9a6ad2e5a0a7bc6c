// Hold check of the two-port RAM wrapper

module rtm_ram_1r1w_hold_check #(
    parameter integer DATA_W = 64,
    parameter integer DEPTH  = 4
) (
    input wire              clk,
    input wire              wr_en,
    input wire              rd_en,
    input wire [DATA_W-1:0] rd_data,
    input wire [DATA_W-1:0] mem    [0:DEPTH-1]
);

  // Flatten the words
  wire [DEPTH*DATA_W-1:0] words;

  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_word
      assign words[index*DATA_W+:DATA_W] = mem[index];
    end
  endgenerate

  reg                    past_valid_reg = 1'b0;
  reg                    wr_en_reg;
  reg                    rd_en_reg;
  reg [      DATA_W-1:0] rd_data_last_reg;
  reg [DEPTH*DATA_W-1:0] words_last_reg;

  // Sample the ports and words one clock back
  always @(posedge clk) begin
    past_valid_reg   <= 1'b1;
    wr_en_reg        <= wr_en;
    rd_en_reg        <= rd_en;
    rd_data_last_reg <= rd_data;
    words_last_reg   <= words;
  end

  // Check no word changes without a write, and no read data without a read
  always @(*) begin
    if (past_valid_reg) begin
      if (!wr_en_reg) begin
        a_words : assert (words == words_last_reg);
      end
      if (!rd_en_reg) begin
        a_read : assert (rd_data == rd_data_last_reg);
      end
    end
  end

endmodule

bind rtm_ram_1r1w rtm_ram_1r1w_hold_check #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
) u_hold_check (
    .clk    (clk),
    .wr_en  (wr_en),
    .rd_en  (rd_en),
    .rd_data(rd_data),
    .mem    (g_array.mem)
);
