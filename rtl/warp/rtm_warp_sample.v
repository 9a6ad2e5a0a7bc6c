// Warp bilinear sampler

module rtm_warp_sample #(
    parameter integer LINE_W = 960,
    parameter integer DIM_W  = 12,
    parameter integer ROWS   = 68,
    parameter integer ABOVE  = 32,
    parameter integer BELOW  = 33,
    parameter integer NEGATE = 0,
    parameter integer TAG_W  = 1,
    parameter integer PITCH  = (LINE_W + 1) / 2,
    parameter integer DEPTH  = (ROWS / 2) * PITCH,
    parameter integer ADDR_W = $clog2(DEPTH),
    parameter integer SLOT_W = $clog2(ROWS)
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [DIM_W-1:0] cfg_width_max,
    input wire [DIM_W-1:0] cfg_height_max,

    input wire              in_valid,
    input wire [ DIM_W-1:0] in_x,
    input wire [ DIM_W-1:0] in_y,
    input wire [SLOT_W-1:0] in_slot,
    input wire [      15:0] in_u,
    input wire [      15:0] in_v,
    input wire              in_eol,
    input wire [ TAG_W-1:0] in_tag,

    output reg  [         3:0] rd_en,
    output wire [4*ADDR_W-1:0] rd_addr,
    input  wire [    4*16-1:0] rd_data,
    output wire                rd_row_done,

    output wire             clamp_pulse,
    output wire             out_valid,
    output wire [     15:0] out_sample,
    output wire [TAG_W-1:0] out_tag
);

  localparam integer FRAC = 6;
  localparam integer ONE = 1 << FRAC;
  localparam integer POS_W = DIM_W + FRAC + 2;
  localparam integer CPOS_W = DIM_W + FRAC;
  localparam integer ROW_PAIRS = ROWS / 2;
  localparam integer PAIR_W = $clog2(ROW_PAIRS);
  localparam integer COL_W = $clog2(PITCH);
  localparam integer WEIGHT_W = 2 * FRAC + 1;
  localparam integer PROD_W = WEIGHT_W + 16;
  localparam integer STAGES = 13;
  localparam integer ROUND_SHIFT = 2 * FRAC;

  reg [STAGES-1:0] valid_reg;

  // Stage 1, input register
  reg [DIM_W-1:0] x1_reg;
  reg [DIM_W-1:0] y1_reg;
  reg [SLOT_W-1:0] slot1_reg;
  reg [15:0] u1_reg;
  reg [15:0] v1_reg;

  // Stage 2, raw position and window
  reg signed [POS_W-1:0] xraw2_reg;
  reg signed [POS_W-1:0] yraw2_reg;
  reg [DIM_W-1:0] y2_reg;
  reg [DIM_W-1:0] top2_reg;
  reg [DIM_W-1:0] bot2_reg;
  reg [SLOT_W-1:0] slot2_reg;

  // Stage 3, clamped to the image
  reg [CPOS_W-1:0] xpos3_reg;
  reg [CPOS_W-1:0] ypos3_reg;
  reg [DIM_W-1:0] y3_reg;
  reg [DIM_W-1:0] top3_reg;
  reg [DIM_W-1:0] bot3_reg;
  reg [SLOT_W-1:0] slot3_reg;

  // Stage 4, clamped to the cached rows
  reg [CPOS_W-1:0] xpos4_reg;
  reg [CPOS_W-1:0] ypos4_reg;
  reg clamped4_reg;
  reg [DIM_W-1:0] y4_reg;
  reg [DIM_W-1:0] bot4_reg;
  reg [SLOT_W-1:0] slot4_reg;

  // Stage 5, integer and fraction parts
  reg [COL_W:0] xi5_reg;
  reg [FRAC-1:0] fx5_reg;
  reg [FRAC-1:0] fy5_reg;
  reg x_edge5_reg;
  reg y_edge5_reg;
  reg signed [SLOT_W+1:0] slot5_reg;

  // Stage 6, row pairs, columns and weights
  reg [PAIR_W-1:0] even_pair6_reg;
  reg [PAIR_W-1:0] odd_pair6_reg;
  reg [COL_W-1:0] even_col6_reg;
  reg [COL_W-1:0] odd_col6_reg;
  reg row_odd6_reg;
  reg col_odd6_reg;
  reg x_edge6_reg;
  reg y_edge6_reg;
  reg [WEIGHT_W-1:0] wa6_reg;
  reg [WEIGHT_W-1:0] wb6_reg;
  reg [WEIGHT_W-1:0] wc6_reg;
  reg [WEIGHT_W-1:0] wd6_reg;

  // Stage 7, row bases
  reg [ADDR_W-1:0] even_base7_reg;
  reg [ADDR_W-1:0] odd_base7_reg;
  reg [COL_W-1:0] even_col7_reg;
  reg [COL_W-1:0] odd_col7_reg;
  reg row_odd7_reg;
  reg col_odd7_reg;
  reg x_edge7_reg;
  reg y_edge7_reg;

  // Stage 8, bank addresses
  reg [ADDR_W-1:0] addr8_reg[0:3];
  reg row_odd8_reg;
  reg col_odd8_reg;
  reg x_edge8_reg;
  reg y_edge8_reg;

  // Stage 9, RAM output
  reg row_odd9_reg;
  reg col_odd9_reg;
  reg x_edge9_reg;
  reg y_edge9_reg;

  // Stages 10 to 13, weighted sum
  reg [15:0] a10_reg;
  reg [15:0] b10_reg;
  reg [15:0] c10_reg;
  reg [15:0] d10_reg;
  reg [PROD_W-1:0] pa11_reg;
  reg [PROD_W-1:0] pb11_reg;
  reg [PROD_W-1:0] pc11_reg;
  reg [PROD_W-1:0] pd11_reg;
  reg [PROD_W:0] s01_12_reg;
  reg [PROD_W:0] s23_12_reg;
  // The rounding shift drops the low bits, and the weights sum to one so the top bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W+1:0] sum13_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Weights ride beside the data
  reg [WEIGHT_W-1:0] wa_reg[7:10];
  reg [WEIGHT_W-1:0] wb_reg[7:10];
  reg [WEIGHT_W-1:0] wc_reg[7:10];
  reg [WEIGHT_W-1:0] wd_reg[7:10];
  reg [TAG_W-1:0] tag_reg[1:STAGES];
  reg eol_reg[1:8];

  // Advance the valid bits
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  // Delay the tag and the row end
  integer stage;
  always @(posedge clk) begin
    tag_reg[1] <= in_tag;
    eol_reg[1] <= in_eol;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
    for (stage = 2; stage <= 8; stage = stage + 1) begin
      eol_reg[stage] <= eol_reg[stage-1];
    end
  end

  // Register the request
  always @(posedge clk) begin
    x1_reg    <= in_x;
    y1_reg    <= in_y;
    slot1_reg <= in_slot;
    u1_reg    <= in_u;
    v1_reg    <= in_v;
  end

  // Form the sample position and the cached window
  wire signed [POS_W-1:0] x_scaled = {2'b00, x1_reg, {FRAC{1'b0}}};
  wire signed [POS_W-1:0] y_scaled = {2'b00, y1_reg, {FRAC{1'b0}}};
  wire signed [POS_W-1:0] u_ext = {{(POS_W - 16) {u1_reg[15]}}, u1_reg};
  wire signed [POS_W-1:0] v_ext = {{(POS_W - 16) {v1_reg[15]}}, v1_reg};
  wire [DIM_W:0] y_below = {1'b0, y1_reg} + BELOW[DIM_W:0];

  always @(posedge clk) begin
    xraw2_reg <= (NEGATE != 0) ? x_scaled - u_ext : x_scaled + u_ext;
    yraw2_reg <= (NEGATE != 0) ? y_scaled - v_ext : y_scaled + v_ext;
    y2_reg    <= y1_reg;
    top2_reg  <= (y1_reg > ABOVE[DIM_W-1:0]) ? y1_reg - ABOVE[DIM_W-1:0] : {DIM_W{1'b0}};
    bot2_reg  <= (y_below > {1'b0, cfg_height_max}) ? cfg_height_max : y_below[DIM_W-1:0];
    slot2_reg <= slot1_reg;
  end

  // Clamp to the image
  wire signed [POS_W-1:0] x_limit = {2'b00, cfg_width_max, {FRAC{1'b0}}};
  wire signed [POS_W-1:0] y_limit = {2'b00, cfg_height_max, {FRAC{1'b0}}};

  always @(posedge clk) begin
    if (xraw2_reg < 0) begin
      xpos3_reg <= {CPOS_W{1'b0}};
    end else if (xraw2_reg > x_limit) begin
      xpos3_reg <= x_limit[CPOS_W-1:0];
    end else begin
      xpos3_reg <= xraw2_reg[CPOS_W-1:0];
    end
    if (yraw2_reg < 0) begin
      ypos3_reg <= {CPOS_W{1'b0}};
    end else if (yraw2_reg > y_limit) begin
      ypos3_reg <= y_limit[CPOS_W-1:0];
    end else begin
      ypos3_reg <= yraw2_reg[CPOS_W-1:0];
    end
    y3_reg    <= y2_reg;
    top3_reg  <= top2_reg;
    bot3_reg  <= bot2_reg;
    slot3_reg <= slot2_reg;
  end

  // Clamp to the cached rows
  wire [CPOS_W-1:0] top_pos = {top3_reg, {FRAC{1'b0}}};
  wire [CPOS_W-1:0] bot_pos = {bot3_reg, {FRAC{1'b0}}};

  always @(posedge clk) begin
    if (ypos3_reg < top_pos) begin
      ypos4_reg    <= top_pos;
      clamped4_reg <= 1'b1;
    end else if (ypos3_reg > bot_pos) begin
      ypos4_reg    <= bot_pos;
      clamped4_reg <= 1'b1;
    end else begin
      ypos4_reg    <= ypos3_reg;
      clamped4_reg <= 1'b0;
    end
    xpos4_reg <= xpos3_reg;
    y4_reg    <= y3_reg;
    bot4_reg  <= bot3_reg;
    slot4_reg <= slot3_reg;
  end

  assign clamp_pulse = valid_reg[3] && clamped4_reg;

  // Split position, find the slot of the top row
  wire [DIM_W-1:0] xi = xpos4_reg[CPOS_W-1:FRAC];
  wire [DIM_W-1:0] yi = ypos4_reg[CPOS_W-1:FRAC];
  // The offset stays within the window and the wrapped slot below the row count
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIM_W:0] row_offset = $signed({1'b0, yi}) - $signed({1'b0, y4_reg});

  always @(posedge clk) begin
    xi5_reg     <= xi[COL_W:0];
    fx5_reg     <= xpos4_reg[FRAC-1:0];
    fy5_reg     <= ypos4_reg[FRAC-1:0];
    x_edge5_reg <= (xi == cfg_width_max);
    y_edge5_reg <= (yi == bot4_reg);
    slot5_reg   <= $signed({2'b00, slot4_reg}) + row_offset[SLOT_W+1:0];
  end

  // Wrap the slot, pick row pairs and column addresses, form the weights
  wire signed [SLOT_W+1:0] rows_signed = $signed({2'b00, ROWS[SLOT_W-1:0]});
  wire signed [SLOT_W+1:0] slot_wrapped = (slot5_reg < 0) ? slot5_reg + rows_signed :
                                           (slot5_reg >= rows_signed) ? slot5_reg - rows_signed :
                                           slot5_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] slot = slot_wrapped[SLOT_W-1:0];
  wire [PAIR_W-1:0] pair_low = slot[SLOT_W-1:1];
  wire [PAIR_W-1:0] pair_next = (pair_low == ROW_PAIRS[PAIR_W-1:0] - 1'b1) ? {PAIR_W{1'b0}} :
                                pair_low + 1'b1;
  wire [FRAC:0] fx_weight = {1'b0, fx5_reg};
  wire [FRAC:0] fy_weight = {1'b0, fy5_reg};
  wire [FRAC:0] fx_rest = ONE[FRAC:0] - fx_weight;
  wire [FRAC:0] fy_rest = ONE[FRAC:0] - fy_weight;

  always @(posedge clk) begin
    even_pair6_reg <= slot[0] ? pair_next : pair_low;
    odd_pair6_reg  <= pair_low;
    even_col6_reg  <= (xi5_reg[0] && !x_edge5_reg) ? xi5_reg[COL_W:1] + 1'b1 : xi5_reg[COL_W:1];
    odd_col6_reg   <= xi5_reg[COL_W:1];
    row_odd6_reg   <= slot[0];
    col_odd6_reg   <= xi5_reg[0];
    x_edge6_reg    <= x_edge5_reg;
    y_edge6_reg    <= y_edge5_reg;
    wa6_reg        <= fx_rest * fy_rest;
    wb6_reg        <= fx_weight * fy_rest;
    wc6_reg        <= fx_rest * fy_weight;
    wd6_reg        <= fx_weight * fy_weight;
  end

  // Scale row pairs by the row pitch
  always @(posedge clk) begin
    even_base7_reg <= even_pair6_reg * PITCH[ADDR_W-1:0];
    odd_base7_reg  <= odd_pair6_reg * PITCH[ADDR_W-1:0];
    even_col7_reg  <= even_col6_reg;
    odd_col7_reg   <= odd_col6_reg;
    row_odd7_reg   <= row_odd6_reg;
    col_odd7_reg   <= col_odd6_reg;
    x_edge7_reg    <= x_edge6_reg;
    y_edge7_reg    <= y_edge6_reg;
    wa_reg[7]      <= wa6_reg;
    wb_reg[7]      <= wb6_reg;
    wc_reg[7]      <= wc6_reg;
    wd_reg[7]      <= wd6_reg;
  end

  // Add the columns, enable only the rows in use
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_en <= 4'b0000;
    end else begin
      rd_en[0] <= valid_reg[6] && (!row_odd7_reg || !y_edge7_reg);
      rd_en[1] <= valid_reg[6] && (!row_odd7_reg || !y_edge7_reg);
      rd_en[2] <= valid_reg[6] && (row_odd7_reg || !y_edge7_reg);
      rd_en[3] <= valid_reg[6] && (row_odd7_reg || !y_edge7_reg);
    end
  end

  always @(posedge clk) begin
    addr8_reg[0] <= even_base7_reg + {{(ADDR_W - COL_W) {1'b0}}, even_col7_reg};
    addr8_reg[1] <= even_base7_reg + {{(ADDR_W - COL_W) {1'b0}}, odd_col7_reg};
    addr8_reg[2] <= odd_base7_reg + {{(ADDR_W - COL_W) {1'b0}}, even_col7_reg};
    addr8_reg[3] <= odd_base7_reg + {{(ADDR_W - COL_W) {1'b0}}, odd_col7_reg};
    row_odd8_reg <= row_odd7_reg;
    col_odd8_reg <= col_odd7_reg;
    x_edge8_reg  <= x_edge7_reg;
    y_edge8_reg  <= y_edge7_reg;
    wa_reg[8]    <= wa_reg[7];
    wb_reg[8]    <= wb_reg[7];
    wc_reg[8]    <= wc_reg[7];
    wd_reg[8]    <= wd_reg[7];
  end

  assign rd_addr = {addr8_reg[3], addr8_reg[2], addr8_reg[1], addr8_reg[0]};
  assign rd_row_done = valid_reg[7] && eol_reg[8];

  // Wait for the RAM
  always @(posedge clk) begin
    row_odd9_reg <= row_odd8_reg;
    col_odd9_reg <= col_odd8_reg;
    x_edge9_reg  <= x_edge8_reg;
    y_edge9_reg  <= y_edge8_reg;
    wa_reg[9]    <= wa_reg[8];
    wb_reg[9]    <= wb_reg[8];
    wc_reg[9]    <= wc_reg[8];
    wd_reg[9]    <= wd_reg[8];
  end

  // Select the four neighbours
  wire [15:0] bank_data[0:3];
  assign bank_data[0] = rd_data[15:0];
  assign bank_data[1] = rd_data[31:16];
  assign bank_data[2] = rd_data[47:32];
  assign bank_data[3] = rd_data[63:48];

  wire [15:0] near_a = bank_data[{row_odd9_reg, col_odd9_reg}];
  wire [15:0] near_b = x_edge9_reg ? near_a : bank_data[{row_odd9_reg, !col_odd9_reg}];
  wire [15:0] near_c = y_edge9_reg ? near_a : bank_data[{!row_odd9_reg, col_odd9_reg}];
  wire [15:0] near_d = y_edge9_reg ? near_b :
                       (x_edge9_reg ? near_c : bank_data[{!row_odd9_reg, !col_odd9_reg}]);

  always @(posedge clk) begin
    a10_reg    <= near_a;
    b10_reg    <= near_b;
    c10_reg    <= near_c;
    d10_reg    <= near_d;
    wa_reg[10] <= wa_reg[9];
    wb_reg[10] <= wb_reg[9];
    wc_reg[10] <= wc_reg[9];
    wd_reg[10] <= wd_reg[9];
  end

  // Multiply by the weights
  always @(posedge clk) begin
    pa11_reg <= wa_reg[10] * a10_reg;
    pb11_reg <= wb_reg[10] * b10_reg;
    pc11_reg <= wc_reg[10] * c10_reg;
    pd11_reg <= wd_reg[10] * d10_reg;
  end

  // Add in a tree
  always @(posedge clk) begin
    s01_12_reg <= {1'b0, pa11_reg} + {1'b0, pb11_reg};
    s23_12_reg <= {1'b0, pc11_reg} + {1'b0, pd11_reg};
  end

  always @(posedge clk) begin
    sum13_reg <= {1'b0, s01_12_reg} + {1'b0, s23_12_reg};
  end

  // Round half up on the short upper part
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] rounded = sum13_reg[ROUND_SHIFT-1+:17] + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid  = valid_reg[STAGES-1];
  assign out_sample = rounded[16:1];
  assign out_tag    = tag_reg[STAGES];

endmodule
