// Column division of a pass between two chains

module rtm_seq_cut #(
    parameter integer STAGES = 32
) (
    input wire clk,

    // Read window of the pass, columns counted from its first read column
    input wire [11:0] width,
    input wire [11:0] core_lo,
    input wire [11:0] core_hi,
    input wire [11:0] first,

    // Valid two clocks after the window, span three clocks after it
    output wire [11:0] cut,
    output wire        split,
    output wire [11:0] near_width,
    output wire [11:0] far_width,
    output wire [11:0] far_column,
    output wire [11:0] span
);

  localparam [12:0] HALO = STAGES[12:0];
  localparam [11:0] NARROW = 12'd8;

  reg [11:0] width_a_reg;
  reg [11:0] lo_a_reg;
  reg [11:0] hi_a_reg;
  reg [11:0] first_a_reg;
  reg [11:0] cut_a_reg;

  reg [11:0] width_b_reg;
  reg split_b_reg;
  reg [11:0] near_b_reg;
  reg [11:0] far_b_reg;
  reg [11:0] column_b_reg;
  reg [11:0] near_end_b_reg;
  reg [11:0] far_range_b_reg;

  reg [11:0] span_c_reg;

  // Round half the width up to whole beats of flow
  wire [8:0] cut_beats = {1'b0, width[11:4]} + {8'd0, (width[3:0] != 4'd0)};

  always @(posedge clk) begin
    width_a_reg <= width;
    lo_a_reg    <= core_lo;
    hi_a_reg    <= core_hi;
    first_a_reg <= first;
    cut_a_reg   <= {cut_beats, 3'd0};
  end

  // Find both cores and the column ranges the chains are fed
  wire [12:0] width_wide = {1'b0, width_a_reg};
  wire [12:0] cut_wide = {1'b0, cut_a_reg};
  wire [12:0] near_end = cut_wide + HALO;
  wire [12:0] far_range = width_wide - cut_wide + HALO;

  always @(posedge clk) begin
    width_b_reg     <= width_a_reg;
    split_b_reg     <= (width_a_reg > NARROW) && (cut_a_reg > lo_a_reg) && (cut_a_reg <= hi_a_reg);
    near_b_reg      <= cut_a_reg - lo_a_reg;
    far_b_reg       <= hi_a_reg + 12'd1 - cut_a_reg;
    column_b_reg    <= first_a_reg + cut_a_reg;
    near_end_b_reg  <= (near_end >= width_wide) ? width_a_reg : near_end[11:0];
    far_range_b_reg <= (cut_wide <= HALO || far_range >= width_wide) ? width_a_reg :
                       far_range[11:0];
  end

  // Take the wider of the two ranges
  always @(posedge clk) begin
    if (!split_b_reg) begin
      span_c_reg <= width_b_reg;
    end else if (near_end_b_reg > far_range_b_reg) begin
      span_c_reg <= near_end_b_reg;
    end else begin
      span_c_reg <= far_range_b_reg;
    end
  end

  assign cut        = cut_a_reg;
  assign split      = split_b_reg;
  assign near_width = near_b_reg;
  assign far_width  = far_b_reg;
  assign far_column = column_b_reg;
  assign span       = span_c_reg;

endmodule
