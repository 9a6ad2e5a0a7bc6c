// Channel command against the buffer of its plane

module rtm_seq_plane_check #(
    parameter integer SPAD_KIB = 512
) (
    // Job
    input wire [11:0] width,
    input wire [11:0] height,
    input wire [ 2:0] nlevels,
    input wire [31:0] in_base,
    input wire [31:0] in_stride,
    input wire [31:0] pyr_base,
    input wire [31:0] prev_base,
    input wire [31:0] prev2_base,
    input wire [31:0] work_base,
    input wire [31:0] flow_base,
    input wire [31:0] flow_stride,
    input wire [31:0] conf_base,
    input wire [31:0] conf_stride,
    input wire        spad_fit,

    // Pass
    input wire [2:0] kind,
    input wire [2:0] level,

    // Command
    input wire [ 3:0] channel,
    input wire [31:0] base,
    input wire [15:0] row_bytes,
    input wire [11:0] rows,
    input wire [31:0] stride,
    input wire        target,

    // Layout of the memory layout section, level l at slice l-1
    output wire [4*12-1:0] level_width,
    output wire [4*12-1:0] level_height,
    output wire [4*16-1:0] luma_stride,
    output wire [4*16-1:0] flow_stride_of,
    output wire [4*16-1:0] grad_stride,
    output wire [4*32-1:0] pyr_offset,
    output wire [4*32-1:0] grad_offset,
    output wire [4*32-1:0] du_offset,
    output wire [4*32-1:0] du2_offset,
    output wire [2*32-1:0] spad_grad_offset,
    output wire [2*32-1:0] spad_du_offset,
    output wire            spad_room,

    output reg contained
);

  // The shared definitions hold many constants this checker does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Halve the sizes level by level, in 13 bits so that 4095 rows give 2048
  wire [11:0] w[0:4];
  wire [11:0] h[0:4];
  wire [15:0] ls[1:4];
  wire [15:0] fs[1:4];
  wire [15:0] gs[1:4];
  wire [31:0] po[1:5];
  wire [31:0] go[1:5];
  wire [31:0] dof[1:4];
  wire [31:0] d2o[1:4];

  assign w[0]  = width;
  assign h[0]  = height;
  assign po[1] = 32'd0;
  assign go[1] = 32'd0;

  genvar l;
  generate
    for (l = 1; l <= 4; l = l + 1) begin : g_level
      assign w[l]   = 12'(({1'b0, w[l-1]} + 13'd1) >> 1);
      assign h[l]   = 12'(({1'b0, h[l-1]} + 13'd1) >> 1);
      assign ls[l]  = ({3'd0, w[l], 1'b0} + 16'd31) & 16'hFFE0;
      assign fs[l]  = ({2'd0, w[l], 2'b0} + 16'd31) & 16'hFFE0;
      assign gs[l]  = ({1'd0, w[l], 3'b0} + 16'd31) & 16'hFFE0;
      assign po[l+1] = po[l] + {16'd0, ls[l]} * {20'd0, h[l]};
      assign dof[l] = go[l] + {16'd0, gs[l]} * {20'd0, h[l]};
      assign d2o[l] = dof[l] + {16'd0, fs[l]} * {20'd0, h[l]};
      assign go[l+1] = d2o[l] + {16'd0, fs[l]} * {20'd0, h[l]};

      assign level_width[(l-1)*12+:12]  = w[l];
      assign level_height[(l-1)*12+:12] = h[l];
      assign luma_stride[(l-1)*16+:16]  = ls[l];
      assign flow_stride_of[(l-1)*16+:16] = fs[l];
      assign grad_stride[(l-1)*16+:16]  = gs[l];
      assign pyr_offset[(l-1)*32+:32]   = po[l];
      assign grad_offset[(l-1)*32+:32]  = go[l];
      assign du_offset[(l-1)*32+:32]    = dof[l];
      assign du2_offset[(l-1)*32+:32]   = d2o[l];
    end
  endgenerate

  // Place level 4 G, level 4 du, level 3 G and level 3 du in the scratchpad
  wire [31:0] spad_du4 = {16'd0, gs[4]} * {20'd0, h[4]};
  wire [31:0] spad_g3 = spad_du4 + {16'd0, fs[4]} * {20'd0, h[4]};
  wire [31:0] spad_du3 = spad_g3 + {16'd0, gs[3]} * {20'd0, h[3]};
  wire [31:0] spad_end = spad_du3 + {16'd0, fs[3]} * {20'd0, h[3]};

  assign spad_grad_offset = {32'd0, spad_g3};
  assign spad_du_offset   = {spad_du4, spad_du3};
  assign spad_room        = (spad_end <= SPAD_KIB * 1024);

  // Name the plane of the command
  reg [31:0] plane_base;
  reg [31:0] plane_stride;
  reg [11:0] plane_rows;
  reg plane_spad;
  reg plane_known;
  reg [31:0] alt_base;
  reg [31:0] alt_stride;
  reg alt_spad;
  reg alt_known;

  wire [2:0] pyr_level = channel[2:0] - RTM_CH_WR0[2:0] + 3'd1;
  wire [2:0] above = level + 3'd1;

  // Pick the G or du plane of a level, in the scratchpad when it fits there
  function automatic [31:0] grad_plane(input [2:0] lvl);
    grad_plane = (spad_fit && lvl >= 3'd3) ? ((lvl == 3'd4) ? 32'd0 : spad_g3) :
        work_base + go[lvl];
  endfunction

  function automatic [31:0] du_plane(input [2:0] lvl);
    du_plane = (spad_fit && lvl >= 3'd3) ? ((lvl == 3'd4) ? spad_du4 : spad_du3) :
        work_base + dof[lvl];
  endfunction

  always @(*) begin
    plane_base   = 32'd0;
    plane_stride = 32'd0;
    plane_rows   = 12'd0;
    plane_spad   = 1'b0;
    plane_known  = 1'b0;
    alt_base     = 32'd0;
    alt_stride   = 32'd0;
    alt_spad     = 1'b0;
    alt_known    = 1'b0;
    if (kind == RTM_PASS_PYR) begin
      if (channel == RTM_CH_RD0) begin
        plane_known  = 1'b1;
        plane_base   = in_base;
        plane_stride = in_stride;
        plane_rows   = height;
      end else if (channel >= RTM_CH_WR0 && pyr_level <= nlevels) begin
        plane_known  = 1'b1;
        plane_base   = pyr_base + po[pyr_level];
        plane_stride = {16'd0, ls[pyr_level]};
        plane_rows   = h[pyr_level];
      end
    end else if (kind == RTM_PASS_COPY) begin
      // Image copies: G and du of the level as one block or the du plane
      // alone, and the du plane of the level above, on either side
      if (channel == RTM_CH_RD5 || channel == RTM_CH_WR0) begin
        plane_known  = spad_fit && (level == 3'd3 || level == 3'd4) && level <= nlevels;
        plane_spad   = target;
        plane_base   = target ? grad_plane(level) : work_base + go[level];
        plane_stride = {16'd0, gs[level]} + {16'd0, fs[level]};
        plane_rows   = h[level];
        alt_known    = plane_known;
        alt_spad     = target;
        alt_base     = target ? du_plane(level) : work_base + dof[level];
        alt_stride   = {16'd0, fs[level]};
      end else if (channel == RTM_CH_RD4 || channel == RTM_CH_WR1) begin
        plane_known  = spad_fit && (above == 3'd3 || above == 3'd4) && above <= nlevels;
        plane_spad   = target;
        plane_base   = target ? du_plane(above) : work_base + dof[above];
        plane_stride = {16'd0, fs[above]};
        plane_rows   = h[above];
      end
    end else if (level >= 3'd1 && level <= nlevels) begin
      plane_rows = h[level];
      case (channel)
        RTM_CH_RD0, RTM_CH_RD1, RTM_CH_RD2: begin
          plane_known  = 1'b1;
          plane_base   = ((channel == RTM_CH_RD0) ? prev_base :
                          (channel == RTM_CH_RD1) ? pyr_base : prev2_base) + po[level];
          plane_stride = {16'd0, ls[level]};
        end
        RTM_CH_RD3: begin
          plane_known  = (level < nlevels);
          plane_base   = du_plane(above);
          plane_spad   = spad_fit && above >= 3'd3;
          plane_stride = {16'd0, fs[above]};
          plane_rows   = h[above];
        end
        RTM_CH_RD4, RTM_CH_WR1, RTM_CH_WR4: begin
          plane_known  = 1'b1;
          plane_base   = du_plane(level);
          plane_spad   = spad_fit && level >= 3'd3;
          plane_stride = {16'd0, fs[level]};
          alt_known    = 1'b1;
          alt_base     = work_base + d2o[level];
          alt_stride   = {16'd0, fs[level]};
        end
        RTM_CH_RD5, RTM_CH_WR0: begin
          plane_known  = 1'b1;
          plane_base   = grad_plane(level);
          plane_spad   = spad_fit && level >= 3'd3;
          plane_stride = {16'd0, gs[level]};
        end
        RTM_CH_WR2: begin
          plane_known  = 1'b1;
          plane_base   = flow_base;
          plane_stride = flow_stride;
          plane_rows   = h[1];
        end
        RTM_CH_WR3: begin
          plane_known  = 1'b1;
          plane_base   = conf_base;
          plane_stride = conf_stride;
          plane_rows   = h[1];
        end
        default: ;
      endcase
    end
  end

  // Start inside the first row, keep every row inside the stride and the
  // rows inside the plane. The second du plane is always in the work buffer.
  wire [31:0] column = base - plane_base;
  wire [31:0] alt_column = base - alt_base;
  wire in_plane = plane_known && (rows <= plane_rows) && (stride == plane_stride) &&
      (target == plane_spad) && ({1'b0, column} + {17'd0, row_bytes} <= {1'b0, plane_stride});
  wire in_alt = alt_known && (rows <= plane_rows) && (stride == alt_stride) &&
      (target == alt_spad) && ({1'b0, alt_column} + {17'd0, row_bytes} <= {1'b0, alt_stride});

  always @(*) begin
    contained = in_plane || in_alt;
  end

endmodule
