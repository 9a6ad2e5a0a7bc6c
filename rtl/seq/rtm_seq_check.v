// Sequencer descriptor checks

module rtm_seq_check #(
    parameter integer STAGES  = 32,
    parameter integer LINE_W  = 960,
    parameter integer CHAINS  = 1,
    parameter integer STRIPE_W = 960,
    parameter integer POST_EN = 1,
    parameter integer TRI_EN  = 1
) (
    input wire clk,

    input wire        evaluate,
    input wire [ 4:0] in_base_low,
    input wire [31:0] in_stride,
    input wire [ 4:0] pyr_base_low,
    input wire [ 4:0] prev_base_low,
    input wire [ 4:0] prev2_base_low,
    input wire [ 4:0] work_base_low,
    input wire [ 4:0] flow_base_low,
    input wire [31:0] flow_stride,
    input wire [ 4:0] conf_base_low,
    input wire [31:0] conf_stride,
    input wire [11:0] width,
    input wire [11:0] height,
    input wire [ 2:0] nlevels,
    input wire        tri_mode,
    input wire [31:0] caps,
    input wire [15:0] alpha2,
    input wire [ 8:0] k0,
    input wire [ 7:0] k1,
    input wire [ 7:0] k2,
    input wire [15:0] p0,
    input wire [15:0] p1,
    input wire [47:0] level_width,
    input wire [47:0] level_height,

    output wire       bad,
    output wire [7:0] code
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CAP_MAX = 512 / STAGES;
  localparam integer WIDTH_MAX = 2 * LINE_W;
  localparam integer STRIPE_CORE = STRIPE_W - 2 * STAGES;
  localparam STRIPE_FITS = (STRIPE_CORE > 0) && (STRIPE_CORE % 8 == 0) && (STAGES % 8 == 0);
  localparam PAIR_LIMIT = (CHAINS == 2) && !((LINE_W > STRIPE_W) && STRIPE_FITS);
  localparam [11:0] PAIR_MAX = STRIPE_W[11:0];
  localparam [2:0] MAX_LEVELS = RTM_MAX_LEVELS[2:0];
  localparam [11:0] MIN_DIM = RTM_MIN_LEVEL_DIM[11:0];
  localparam [17:0] PREFILTER_SUM = 18'd16384;

  reg bad_size_reg;
  reg bad_levels_reg;
  reg bad_level_size_reg;
  reg bad_align_reg;
  reg bad_cap_reg;
  reg bad_mode_reg;
  reg bad_kernel_reg;
  reg bad_alpha_reg;

  // Gather per-level and address terms
  integer level;
  reg any_level_small;
  reg any_cap_high;
  reg [4:0] used_bases;
  reg [4:0] used_strides;
  reg [10:0] kernel_sum;
  reg [17:0] prefilter_sum;

  always @(*) begin
    any_level_small = 1'b0;
    any_cap_high    = 1'b0;
    for (level = 0; level < RTM_MAX_LEVELS; level = level + 1) begin
      if (level < nlevels &&
          (level_width[level*12+:12] < MIN_DIM || level_height[level*12+:12] < MIN_DIM)) begin
        any_level_small = 1'b1;
      end
      if (caps[level*8+:8] > CAP_MAX[7:0]) begin
        any_cap_high = 1'b1;
      end
    end
    used_bases = in_base_low | pyr_base_low | prev_base_low | work_base_low | flow_base_low |
                 (tri_mode ? prev2_base_low : 5'd0) | ((POST_EN != 0) ? conf_base_low : 5'd0);
    used_strides = in_stride[4:0] | flow_stride[4:0] | ((POST_EN != 0) ? conf_stride[4:0] : 5'd0);
    kernel_sum = {2'd0, k0} + {2'd0, k1, 1'b0} + {2'd0, k2, 1'b0};
    prefilter_sum = {2'd0, p0} + {1'b0, p1, 1'b0};
  end

  // Register every check
  always @(posedge clk) begin
    if (evaluate) begin
      bad_size_reg <= (width == 12'd0) || (height == 12'd0) || ({20'd0, width} > WIDTH_MAX) ||
                      (PAIR_LIMIT && level_width[11:0] > PAIR_MAX);
      bad_levels_reg <= (nlevels == 3'd0) || (nlevels > MAX_LEVELS);
      bad_level_size_reg <= any_level_small;
      bad_align_reg <= (used_bases != 5'd0) || (used_strides != 5'd0) ||
                       (in_stride < {19'd0, width, 1'b0}) ||
                       (flow_stride < {18'd0, level_width[11:0], 2'b0}) ||
                       ((POST_EN != 0) && (conf_stride < {20'd0, level_width[11:0]}));
      bad_cap_reg <= any_cap_high;
      bad_mode_reg <= tri_mode && (TRI_EN == 0);
      bad_kernel_reg <= (kernel_sum != RTM_KERNEL_SUM[10:0]) || (prefilter_sum != PREFILTER_SUM);
      bad_alpha_reg <= (alpha2 == 16'd0);
    end
  end

  // Report the first failed check by priority
  assign bad = bad_size_reg || bad_levels_reg || bad_level_size_reg || bad_align_reg ||
               bad_cap_reg || bad_mode_reg || bad_kernel_reg || bad_alpha_reg;
  assign code = bad_size_reg ? RTM_ERR_SIZE :
                bad_levels_reg ? RTM_ERR_LEVELS :
                bad_level_size_reg ? RTM_ERR_SIZE :
                bad_align_reg ? RTM_ERR_ALIGN :
                bad_cap_reg ? RTM_ERR_CAP :
                bad_mode_reg ? RTM_ERR_MODE :
                bad_kernel_reg ? RTM_ERR_KERNEL : RTM_ERR_ALPHA;

endmodule
