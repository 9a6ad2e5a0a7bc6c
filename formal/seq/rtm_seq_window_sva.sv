// Channel command window and layout checker of the sequencer

module rtm_seq_window_sva #(
    parameter integer SPAD_EN  = 1,
    parameter integer SPAD_KIB = 512
) (
    input wire clk,
    input wire rst_n,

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
    input wire [ 2:0] kind,
    input wire [ 2:0] level,

    input wire        layout_start,
    input wire        layout_done,
    input wire [47:0] level_width,
    input wire [47:0] level_height,
    input wire [63:0] luma_stride,
    input wire [63:0] flow_stride_of,
    input wire [63:0] grad_stride,
    input wire [127:0] pyr_offset,
    input wire [127:0] grad_offset,
    input wire [127:0] du_offset,
    input wire [127:0] du2_offset,
    // The upper slice of the scratchpad G offsets is level 4 G, always at 0
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [63:0] spad_grad_offset,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [63:0] spad_du_offset,
    input wire        spad_fit,

    input wire        ch_cmd_valid,
    input wire [ 3:0] ch_cmd_channel,
    input wire [31:0] ch_cmd_base,
    input wire [15:0] ch_cmd_row_bytes,
    input wire [11:0] ch_cmd_rows,
    input wire [31:0] ch_cmd_stride,
    input wire        ch_cmd_target
);

  wire [47:0] spec_width;
  wire [47:0] spec_height;
  wire [63:0] spec_luma;
  wire [63:0] spec_flow;
  wire [63:0] spec_grad;
  wire [127:0] spec_pyr;
  wire [127:0] spec_grad_offset;
  wire [127:0] spec_du;
  wire [127:0] spec_du2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] spec_spad_grad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] spec_spad_du;
  wire spec_room;
  wire contained;

  rtm_seq_plane_check #(
      .SPAD_KIB(SPAD_KIB)
  ) u_check (
      .width           (width),
      .height          (height),
      .nlevels         (nlevels),
      .in_base         (in_base),
      .in_stride       (in_stride),
      .pyr_base        (pyr_base),
      .prev_base       (prev_base),
      .prev2_base      (prev2_base),
      .work_base       (work_base),
      .flow_base       (flow_base),
      .flow_stride     (flow_stride),
      .conf_base       (conf_base),
      .conf_stride     (conf_stride),
      .spad_fit        (spad_fit),
      .kind            (kind),
      .level           (level),
      .channel         (ch_cmd_channel),
      .base            (ch_cmd_base),
      .row_bytes       (ch_cmd_row_bytes),
      .rows            (ch_cmd_rows),
      .stride          (ch_cmd_stride),
      .target          (ch_cmd_target),
      .level_width     (spec_width),
      .level_height    (spec_height),
      .luma_stride     (spec_luma),
      .flow_stride_of  (spec_flow),
      .grad_stride     (spec_grad),
      .pyr_offset      (spec_pyr),
      .grad_offset     (spec_grad_offset),
      .du_offset       (spec_du),
      .du2_offset      (spec_du2),
      .spad_grad_offset(spec_spad_grad),
      .spad_du_offset  (spec_spad_du),
      .spad_room       (spec_room),
      .contained       (contained)
  );

  // Check every programmed window lies in the buffer of its plane
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) ch_cmd_valid |-> contained);

  // Note the sizes the layout was started with, because the next job's
  // sizes are taken before its layout starts
  reg [23:0] layout_size_reg;
  always @(posedge clk) begin
    if (layout_start) begin
      layout_size_reg <= {height, width};
    end
  end

  wire layout_current = layout_done && !layout_start && (layout_size_reg == {height, width});

  // Check the layout against the memory layout section once it is done
  a_layout_sizes :
  assert property (@(posedge clk) disable iff (!rst_n)
      layout_current |-> level_width == spec_width && level_height == spec_height &&
      luma_stride == spec_luma && flow_stride_of == spec_flow && grad_stride == spec_grad);
  a_layout_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
      layout_current |-> pyr_offset == spec_pyr && grad_offset == spec_grad_offset &&
      du_offset == spec_du && du2_offset == spec_du2);
  a_layout_spad :
  assert property (@(posedge clk) disable iff (!rst_n)
      layout_current |-> spad_fit == ((SPAD_EN != 0) && spec_room) &&
      spad_grad_offset[31:0] == spec_spad_grad[31:0] && spad_du_offset == spec_spad_du);

endmodule

bind rtm_seq_ctx rtm_seq_window_sva #(
    .SPAD_EN (SPAD_EN),
    .SPAD_KIB(SPAD_KIB)
) u_window_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .width           (width_reg),
    .height          (height_reg),
    .nlevels         (nlevels),
    .in_base         (in_base_reg),
    .in_stride       (in_stride_reg),
    .pyr_base        (pyr_base_reg),
    .prev_base       (prev_base_reg),
    .prev2_base      (prev2_base_reg),
    .work_base       (work_base_reg),
    .flow_base       (flow_base_reg),
    .flow_stride     (flow_stride_reg),
    .conf_base       (conf_base_reg),
    .conf_stride     (conf_stride_reg),
    .kind            (pass_kind),
    .level           (level),
    .layout_start    (layout_start),
    .layout_done     (layout_done),
    .level_width     (level_width),
    .level_height    (level_height),
    .luma_stride     (luma_stride),
    .flow_stride_of  (lflow_stride),
    .grad_stride     (grad_stride),
    .pyr_offset      (pyr_offset),
    .grad_offset     (grad_offset),
    .du_offset       (du_offset),
    .du2_offset      (du2_offset),
    .spad_grad_offset(spad_grad_offset),
    .spad_du_offset  (spad_du_offset),
    .spad_fit        (spad_fit),
    .ch_cmd_valid    (ch_cmd_valid),
    .ch_cmd_channel  (ch_cmd_channel),
    .ch_cmd_base     (ch_cmd_base),
    .ch_cmd_row_bytes(ch_cmd_row_bytes),
    .ch_cmd_rows     (ch_cmd_rows),
    .ch_cmd_stride   (ch_cmd_stride),
    .ch_cmd_target   (ch_cmd_target)
);
