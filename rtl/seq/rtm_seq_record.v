// Sequencer pyramid record

module rtm_seq_record (
    input wire clk,
    input wire rst_n,

    // Record updates
    input wire        clear,
    input wire        push,
    input wire [31:0] pyr_base,
    input wire [11:0] width,
    input wire [11:0] height,
    input wire [ 2:0] nlevels,
    input wire        tri_mode,

    // Previous pyramids of the job
    input  wire        evaluate,
    input  wire [31:0] prev_base,
    input  wire [31:0] prev2_base,
    output wire        prev_known
);

  localparam integer RECENT = 0;
  localparam integer OLDER = 1;

  reg [1:0] valid_reg;
  reg [31:0] base_reg[0:1];
  reg [11:0] width_reg[0:1];
  reg [11:0] height_reg[0:1];
  reg [2:0] levels_reg[0:1];
  reg recent_match_reg;
  reg older_match_reg;

  // Keep the newest PYR, and the one before it in three-frame mode
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
    end else if (clear) begin
      valid_reg <= 2'b00;
    end else if (push) begin
      valid_reg <= {tri_mode & valid_reg[RECENT], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      base_reg[RECENT]   <= pyr_base;
      width_reg[RECENT]  <= width;
      height_reg[RECENT] <= height;
      levels_reg[RECENT] <= nlevels;
      base_reg[OLDER]    <= base_reg[RECENT];
      width_reg[OLDER]   <= width_reg[RECENT];
      height_reg[OLDER]  <= height_reg[RECENT];
      levels_reg[OLDER]  <= levels_reg[RECENT];
    end
  end

  // Match PREV_BASE to the recent entry and PREV2_BASE to the older one
  always @(posedge clk) begin
    if (evaluate) begin
      recent_match_reg <= valid_reg[RECENT] && (base_reg[RECENT] == prev_base) &&
                          (width_reg[RECENT] == width) && (height_reg[RECENT] == height) &&
                          (levels_reg[RECENT] >= nlevels);
      older_match_reg <= valid_reg[OLDER] && (base_reg[OLDER] == prev2_base) &&
                         (width_reg[OLDER] == width) && (height_reg[OLDER] == height) &&
                         (levels_reg[OLDER] >= nlevels);
    end
  end

  assign prev_known = recent_match_reg && (!tri_mode || older_match_reg);

endmodule
