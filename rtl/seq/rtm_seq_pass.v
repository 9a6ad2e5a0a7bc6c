// Channel commands of one pass

module rtm_seq_pass #(
    parameter integer POST_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // Pass to program
    input  wire       start,
    input  wire       cancel,
    input  wire [2:0] kind,
    input  wire [2:0] level,
    input  wire [2:0] nlevels,
    input  wire       tri_mode,
    output wire       busy,

    // Image copy: G and du of the level into WR0, flow of the level above into WR1
    input wire copy_restore,
    input wire copy_a,
    input wire copy_a_du,
    input wire copy_b,

    // Stripe window and du planes of a striped level
    input wire        stripe,
    input wire [11:0] read_start,
    input wire [11:0] read_width,
    input wire [11:0] core_start,
    input wire [11:0] core_width,
    input wire        du_skip,
    input wire        du_read_second,
    input wire        du_write_second,

    // Core columns of each chain in a divided pass, chain 1's from its level column
    input wire        split,
    input wire [11:0] near_width,
    input wire [11:0] far_width,
    input wire [11:0] far_column,

    // Job buffers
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
    input wire [11:0] width,
    input wire [11:0] height,

    // Layout per level l = 1 to 4 at slice l-1
    input wire [4*12-1:0] level_width,
    input wire [4*12-1:0] level_height,
    input wire [4*16-1:0] luma_stride,
    input wire [4*16-1:0] lflow_stride,
    input wire [4*16-1:0] grad_stride,
    input wire [4*32-1:0] pyr_offset,
    input wire [4*32-1:0] grad_offset,
    input wire [4*32-1:0] du_offset,
    input wire [4*32-1:0] du2_offset,

    // Scratchpad planes of levels 3 and 4 at slices 0 and 1
    input wire            spad_fit,
    input wire [2*32-1:0] spad_grad_offset,
    input wire [2*32-1:0] spad_du_offset,

    // DMA channel commands
    output reg        ch_cmd_valid,
    output reg [ 3:0] ch_cmd_channel,
    output reg [31:0] ch_cmd_base,
    output reg [15:0] ch_cmd_row_bytes,
    output reg [11:0] ch_cmd_rows,
    output reg [31:0] ch_cmd_stride,
    output reg        ch_cmd_target
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] LAST_CHANNEL = RTM_NUM_CH[3:0] - 4'd1;

  reg walk_reg;
  reg [3:0] channel_reg;

  // Select stage
  reg sel_valid_reg;
  reg [3:0] sel_channel_reg;
  reg [31:0] sel_base_reg;
  reg [31:0] sel_offset_reg;
  reg [31:0] sel_column_reg;
  reg sel_target_reg;
  reg [15:0] sel_row_bytes_reg;
  reg [11:0] sel_rows_reg;
  reg [31:0] sel_stride_reg;

  // Level l and level l+1 slices
  wire [1:0] here = level[1:0] - 2'd1;
  wire [1:0] above = level[1:0];

  wire [11:0] w_here = level_width[here*12+:12];
  wire [11:0] h_here = level_height[here*12+:12];
  wire [11:0] w_above = level_width[above*12+:12];
  wire [11:0] h_above = level_height[above*12+:12];
  wire [11:0] w_one = level_width[11:0];
  wire [11:0] h_one = level_height[11:0];

  wire is_pyr = (kind == RTM_PASS_PYR);
  wire is_solve0 = (kind == RTM_PASS_SOLVE0);
  wire is_solve = (kind == RTM_PASS_SOLVE);
  wire is_final = (kind == RTM_PASS_FINAL);
  wire is_prop = (kind == RTM_PASS_PROP);
  wire is_zero = (kind == RTM_PASS_ZERO);
  wire is_grad = (kind == RTM_PASS_GRAD);
  wire is_copy = (kind == RTM_PASS_COPY);
  wire warps = is_solve0 | is_grad;
  wire writes_flow = is_final | is_prop | is_zero;
  wire coarsest = (level == nlevels);
  wire output_level = (level == 3'd1);

  // Planes of levels 3 and 4 sit in the scratchpad when the job fits
  wire spad_here = spad_fit & here[1];
  wire spad_above = spad_fit & above[1];
  wire [31:0] grad_here_offset = spad_here ? spad_grad_offset[here[0]*32+:32] :
                                 grad_offset[here*32+:32];
  wire [31:0] du_here_offset = spad_here ? spad_du_offset[here[0]*32+:32] : du_offset[here*32+:32];
  wire [31:0] du_above_offset = spad_above ? spad_du_offset[above[0]*32+:32] :
                                du_offset[above*32+:32];
  wire [31:0] du2_here_offset = du2_offset[here*32+:32];
  wire [31:0] plane_base = spad_here ? 32'd0 : work_base;

  // Image segments in the scratchpad and in the work buffer. Segment A
  // starts at its du plane when the SPILL leaves out a saved G plane.
  wire [15:0] block_row = copy_a_du ? lflow_stride[here*16+:16] :
                          grad_stride[here*16+:16] + lflow_stride[here*16+:16];
  wire [31:0] block_spad = copy_a_du ? spad_du_offset[here[0]*32+:32] :
                           spad_grad_offset[here[0]*32+:32];
  wire [31:0] block_work = work_base + (copy_a_du ? du_offset[here*32+:32] : grad_offset[here*32+:32]);
  wire [31:0] flow_spad = spad_du_offset[above[0]*32+:32];
  wire [31:0] flow_work = work_base + du_offset[above*32+:32];

  // Row lengths and column offsets of a stripe
  wire [11:0] du_read_pixels = stripe ? read_width : w_here;
  wire [11:0] du_write_pixels = stripe ? core_width : w_here;
  wire [11:0] read_column = stripe ? read_start : 12'd0;
  wire [11:0] write_column = stripe ? core_start : 12'd0;
  wire divided = is_solve & split;
  wire [11:0] near_pixels = divided ? near_width : du_write_pixels;

  // Map a channel of the current pass to its buffer
  reg use_channel;
  reg [31:0] base_value;
  reg [31:0] offset_value;
  reg [31:0] column_value;
  reg target_value;
  reg [15:0] row_bytes_value;
  reg [11:0] rows_value;
  reg [31:0] stride_value;

  // Pyramid write of level c - WR0 + 1 in PYR
  wire [1:0] pyr_slot = channel_reg[1:0] - 2'd2;
  wire [2:0] pyr_level = {1'b0, pyr_slot} + 3'd1;

  always @(*) begin
    use_channel     = 1'b0;
    base_value      = work_base;
    offset_value    = 32'd0;
    column_value    = 32'd0;
    target_value    = 1'b0;
    row_bytes_value = 16'd0;
    rows_value      = 12'd0;
    stride_value    = 32'd0;
    case (channel_reg)
      RTM_CH_RD0: begin
        if (is_pyr) begin
          use_channel     = 1'b1;
          base_value      = in_base;
          row_bytes_value = {3'd0, width, 1'b0};
          rows_value      = height;
          stride_value    = in_stride;
        end else begin
          use_channel     = warps;
          base_value      = prev_base;
          offset_value    = pyr_offset[here*32+:32];
          row_bytes_value = {3'd0, w_here, 1'b0};
          rows_value      = h_here;
          stride_value    = {16'd0, luma_stride[here*16+:16]};
        end
      end
      RTM_CH_RD1, RTM_CH_RD2: begin
        use_channel     = warps & ((channel_reg == RTM_CH_RD1) | tri_mode);
        base_value      = (channel_reg == RTM_CH_RD1) ? pyr_base : prev2_base;
        offset_value    = pyr_offset[here*32+:32];
        row_bytes_value = {3'd0, w_here, 1'b0};
        rows_value      = h_here;
        stride_value    = {16'd0, luma_stride[here*16+:16]};
      end
      RTM_CH_RD3: begin
        use_channel     = (warps | writes_flow) & ~coarsest;
        base_value      = spad_above ? 32'd0 : work_base;
        offset_value    = du_above_offset;
        target_value    = spad_above;
        row_bytes_value = {2'd0, w_above, 2'b0};
        rows_value      = h_above;
        stride_value    = {16'd0, lflow_stride[above*16+:16]};
      end
      RTM_CH_RD4: begin
        use_channel     = (is_solve & ~du_skip) | is_final | is_prop;
        base_value      = du_read_second ? work_base : plane_base;
        offset_value    = du_read_second ? du2_here_offset : du_here_offset;
        column_value    = {18'd0, read_column, 2'b0};
        target_value    = spad_here & ~du_read_second;
        row_bytes_value = {2'd0, du_read_pixels, 2'b0};
        rows_value      = h_here;
        stride_value    = {16'd0, lflow_stride[here*16+:16]};
      end
      RTM_CH_RD5: begin
        use_channel     = is_solve | is_final | (is_prop & output_level);
        base_value      = plane_base;
        offset_value    = grad_here_offset;
        column_value    = {17'd0, read_column, 3'b0};
        target_value    = spad_here;
        row_bytes_value = {1'd0, du_read_pixels, 3'b0};
        rows_value      = h_here;
        stride_value    = {16'd0, grad_stride[here*16+:16]};
      end
      default: begin
        if (is_pyr && channel_reg <= RTM_CH_WR3) begin
          use_channel     = (pyr_level <= nlevels);
          base_value      = pyr_base;
          offset_value    = pyr_offset[pyr_slot*32+:32];
          row_bytes_value = {3'd0, level_width[pyr_slot*12+:12], 1'b0};
          rows_value      = level_height[pyr_slot*12+:12];
          stride_value    = {16'd0, luma_stride[pyr_slot*16+:16]};
        end else if (is_pyr) begin
          use_channel = 1'b0;
        end else if (channel_reg == RTM_CH_WR0) begin
          use_channel     = warps;
          base_value      = plane_base;
          offset_value    = grad_here_offset;
          target_value    = spad_here;
          row_bytes_value = {1'd0, w_here, 3'b0};
          rows_value      = h_here;
          stride_value    = {16'd0, grad_stride[here*16+:16]};
        end else if (channel_reg == RTM_CH_WR1 || channel_reg == RTM_CH_WR4) begin
          use_channel     = (channel_reg == RTM_CH_WR4) ? divided :
                            is_solve0 | is_solve | (writes_flow & ~output_level);
          base_value      = du_write_second ? work_base : plane_base;
          offset_value    = du_write_second ? du2_here_offset : du_here_offset;
          column_value    = {18'd0, write_column, 2'b0};
          target_value    = spad_here & ~du_write_second;
          row_bytes_value = {2'd0, near_pixels, 2'b0};
          rows_value      = h_here;
          stride_value    = {16'd0, lflow_stride[here*16+:16]};
          if (channel_reg == RTM_CH_WR4) begin
            column_value    = {18'd0, far_column, 2'b0};
            row_bytes_value = {2'd0, far_width, 2'b0};
          end
        end else if (channel_reg == RTM_CH_WR2) begin
          use_channel     = writes_flow & output_level;
          base_value      = flow_base;
          row_bytes_value = {2'd0, w_one, 2'b0};
          rows_value      = h_one;
          stride_value    = flow_stride;
        end else begin
          use_channel     = writes_flow & output_level & (POST_EN != 0);
          base_value      = conf_base;
          row_bytes_value = {4'd0, w_one};
          rows_value      = h_one;
          stride_value    = conf_stride;
        end
      end
    endcase

    // Copy passes read one side and write the other
    if (is_copy) begin
      use_channel = 1'b0;
      if (channel_reg == RTM_COPY_BLOCK_RD || channel_reg == RTM_COPY_BLOCK_WR) begin
        use_channel     = copy_a;
        target_value    = copy_restore ^ (channel_reg == RTM_COPY_BLOCK_RD);
        base_value      = target_value ? block_spad : block_work;
        row_bytes_value = block_row;
        rows_value      = h_here;
        stride_value    = {16'd0, block_row};
      end else if (channel_reg == RTM_COPY_FLOW_RD || channel_reg == RTM_COPY_FLOW_WR) begin
        use_channel     = copy_b;
        target_value    = copy_restore ^ (channel_reg == RTM_COPY_FLOW_RD);
        base_value      = target_value ? flow_spad : flow_work;
        row_bytes_value = lflow_stride[above*16+:16];
        rows_value      = h_above;
        stride_value    = {16'd0, lflow_stride[above*16+:16]};
      end
      offset_value = 32'd0;
      column_value = 32'd0;
    end
  end

  // Walk the channels, one a clock
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg      <= 1'b0;
      channel_reg   <= 4'd0;
      sel_valid_reg <= 1'b0;
      ch_cmd_valid  <= 1'b0;
    end else if (cancel) begin
      walk_reg      <= 1'b0;
      sel_valid_reg <= 1'b0;
      ch_cmd_valid  <= 1'b0;
    end else begin
      if (start) begin
        walk_reg    <= 1'b1;
        channel_reg <= 4'd0;
      end else if (walk_reg) begin
        walk_reg    <= (channel_reg != LAST_CHANNEL);
        channel_reg <= channel_reg + 4'd1;
      end
      sel_valid_reg <= walk_reg & use_channel;
      ch_cmd_valid  <= sel_valid_reg;
    end
  end

  // Register the selected buffer, then add its offset
  always @(posedge clk) begin
    sel_channel_reg   <= channel_reg;
    sel_base_reg      <= base_value;
    sel_offset_reg    <= offset_value;
    sel_column_reg    <= column_value;
    sel_target_reg    <= target_value;
    sel_row_bytes_reg <= row_bytes_value;
    sel_rows_reg      <= rows_value;
    sel_stride_reg    <= stride_value;

    ch_cmd_channel    <= sel_channel_reg;
    ch_cmd_base       <= sel_base_reg + sel_offset_reg + sel_column_reg;
    ch_cmd_row_bytes  <= sel_row_bytes_reg;
    ch_cmd_rows       <= sel_rows_reg;
    ch_cmd_stride     <= sel_stride_reg;
    ch_cmd_target     <= sel_target_reg;
  end

  assign busy = walk_reg | sel_valid_reg | ch_cmd_valid;

endmodule
