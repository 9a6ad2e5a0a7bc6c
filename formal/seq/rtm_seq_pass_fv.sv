// Channel command window proof harness

module rtm_seq_pass_fv #(
    parameter integer POST_EN   = 1,
    parameter integer STAGES    = 2,
    parameter integer STRIPE_W  = 8,
    parameter integer SPAD_KIB  = 32,
    parameter integer MAX_WIDTH = 40,
    parameter integer MAX_ROWS  = 12
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire cancel,
    input wire [375:0] picks
);

  `include "rtm_defs.vh"

  // Start in reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Pick one job and one pass for the whole run
  reg [375:0] picks_reg;
  always @(posedge clk) picks_reg <= picks;
  always @(*) begin
    if (past_valid_reg) assume (picks == picks_reg);
  end

  wire [11:0] width = picks[0+:12];
  wire [11:0] height = picks[12+:12];
  wire [2:0] nlevels = picks[24+:3];
  wire tri_mode = picks[27];
  wire [31:0] in_base = picks[28+:32];
  wire [31:0] in_stride = picks[60+:32];
  wire [31:0] pyr_base = picks[92+:32];
  wire [31:0] prev_base = picks[124+:32];
  wire [31:0] prev2_base = picks[156+:32];
  wire [31:0] work_base = picks[188+:32];
  wire [31:0] flow_base = picks[220+:32];
  wire [31:0] flow_stride = picks[252+:32];
  wire [31:0] conf_base = picks[284+:32];
  wire [31:0] conf_stride = picks[316+:32];
  wire spad_en = picks[348];
  wire [2:0] kind = picks[349+:3];
  wire [2:0] level = picks[352+:3];
  wire stripe = picks[355];
  wire [11:0] core_start = picks[356+:12];
  wire du_skip = picks[368];
  wire du_read_second = picks[369];
  wire du_write_second = picks[370];
  wire copy_restore = picks[371];
  wire copy_a = picks[372];
  wire copy_b = picks[373];
  wire copy_a_du = picks[374];
  wire divide = picks[375];

  // Layout as the memory layout section gives it
  wire [4*12-1:0] level_width;
  wire [4*12-1:0] level_height;
  wire [4*16-1:0] luma_stride;
  wire [4*16-1:0] lflow_stride;
  wire [4*16-1:0] grad_stride;
  wire [4*32-1:0] pyr_offset;
  wire [4*32-1:0] grad_offset;
  wire [4*32-1:0] du_offset;
  wire [4*32-1:0] du2_offset;
  wire [2*32-1:0] spad_grad_offset;
  wire [2*32-1:0] spad_du_offset;
  wire spad_room;
  wire spad_fit = spad_en & spad_room;
  wire contained;

  wire ch_cmd_valid;
  wire [3:0] ch_cmd_channel;
  wire [31:0] ch_cmd_base;
  wire [15:0] ch_cmd_row_bytes;
  wire [11:0] ch_cmd_rows;
  wire [31:0] ch_cmd_stride;
  wire ch_cmd_target;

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
      .spad_room       (spad_room),
      .contained          (contained)
  );

  // Keep to jobs the descriptor checks accept, at small sizes
  wire [11:0] w_one = level_width[11:0];
  wire [11:0] w_here = level_width[(level-3'd1)*12+:12];

  always @(*) begin
    assume (width >= 12'd1 && width <= MAX_WIDTH && height >= 12'd1 && height <= MAX_ROWS);
    assume (nlevels >= 3'd1 && nlevels <= 3'd4);
    assume (in_stride >= {19'd0, width, 1'b0} && flow_stride >= {18'd0, w_one, 2'b0});
    if (POST_EN != 0) assume (conf_stride >= {20'd0, w_one});
    assume (level >= 3'd1 && level <= nlevels);
  end

  // Copy only the image segments the sequencer finds live
  always @(*) begin
    if (kind == RTM_PASS_COPY) begin
      assume (!stripe && (copy_a || copy_b));
      if (copy_a) assume (spad_fit && (level == 3'd3 || level == 3'd4));
      if (copy_b) assume (spad_fit && (level == 3'd2 || level == 3'd3) && level < nlevels);
      if (copy_a_du) assume (copy_a && !copy_restore);
    end
  end

  // Stripe only a level wider than the chain, from a core start inside it
  wire [11:0] read_start;
  wire [11:0] read_width;
  wire [11:0] core_width;
  wire window_last;
  wire [11:0] core_lo;
  wire [11:0] core_hi;

  rtm_seq_window #(
      .STAGES  (STAGES),
      .STRIPE_W(STRIPE_W)
  ) u_window (
      .width     (w_here),
      .core_start(core_start),
      .last      (window_last),
      .read_start(read_start),
      .read_width(read_width),
      .core_width(core_width),
      .core_lo   (core_lo),
      .core_hi   (core_hi)
  );

  always @(*) begin
    if (stripe) assume (w_here > STRIPE_W && core_start < w_here && core_start % (STRIPE_W - 2 * STAGES) == 0);
  end

  // Divide a SOLVE pass at half its read width, rounded up to eight columns,
  // when both chains keep a core column
  wire [11:0] pass_width = stripe ? read_width : w_here;
  wire [11:0] own_lo = stripe ? core_lo : 12'd0;
  wire [11:0] own_hi = stripe ? core_hi : w_here - 12'd1;
  wire [11:0] cut = ((pass_width + 12'd1) / 12'd2 + 12'd7) / 12'd8 * 12'd8;
  wire split = divide && (kind == RTM_PASS_SOLVE) && (pass_width > 12'd8) && (cut > own_lo) &&
               (cut <= own_hi);

  rtm_seq_pass #(
      .POST_EN(POST_EN)
  ) u_pass (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .cancel          (cancel),
      .kind            (kind),
      .level           (level),
      .nlevels         (nlevels),
      .tri_mode        (tri_mode),
      .busy            (),
      .copy_restore    (copy_restore),
      .copy_a          (copy_a),
      .copy_a_du       (copy_a_du),
      .copy_b          (copy_b),
      .stripe          (stripe),
      .read_start      (read_start),
      .read_width      (read_width),
      .core_start      (core_start),
      .core_width      (core_width),
      .du_skip         (du_skip),
      .du_read_second  (du_read_second),
      .du_write_second (du_write_second),
      .split           (split),
      .near_width      (cut - own_lo),
      .far_width       (own_hi + 12'd1 - cut),
      .far_column      ((stripe ? read_start : 12'd0) + cut),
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
      .width           (width),
      .height          (height),
      .level_width     (level_width),
      .level_height    (level_height),
      .luma_stride     (luma_stride),
      .lflow_stride    (lflow_stride),
      .grad_stride     (grad_stride),
      .pyr_offset      (pyr_offset),
      .grad_offset     (grad_offset),
      .du_offset       (du_offset),
      .du2_offset      (du2_offset),
      .spad_fit        (spad_fit),
      .spad_grad_offset(spad_grad_offset),
      .spad_du_offset  (spad_du_offset),
      .ch_cmd_valid    (ch_cmd_valid),
      .ch_cmd_channel  (ch_cmd_channel),
      .ch_cmd_base     (ch_cmd_base),
      .ch_cmd_row_bytes(ch_cmd_row_bytes),
      .ch_cmd_rows     (ch_cmd_rows),
      .ch_cmd_stride   (ch_cmd_stride),
      .ch_cmd_target   (ch_cmd_target)
  );

  // Check every programmed window lies in the buffer of its plane. The
  // channel walk stops at the last channel, which makes the check inductive.
  always @(*) begin
    if (past_valid_reg && rst_n) begin
      if (ch_cmd_valid) a_inside : assert (contained);
      if (u_pass.walk_reg) a_walk : assert (u_pass.channel_reg <= RTM_CH_WR4);
    end
  end

  // Show commands of a striped pass and of a scratchpad plane
  always @(*) begin
    if (past_valid_reg && rst_n) begin
      c_stripe : cover (ch_cmd_valid && stripe && core_start != 12'd0 && ch_cmd_channel == RTM_CH_RD4);
      c_spad : cover (ch_cmd_valid && ch_cmd_target && ch_cmd_channel == RTM_CH_WR0);
      c_divided : cover (ch_cmd_valid && split && ch_cmd_channel == RTM_CH_WR4);
      c_pyr : cover (ch_cmd_valid && kind == RTM_PASS_PYR && ch_cmd_channel == RTM_CH_WR3);
      c_copy : cover (ch_cmd_valid && kind == RTM_PASS_COPY && copy_restore && ch_cmd_target &&
                      ch_cmd_channel == RTM_COPY_FLOW_WR);
      c_copy_du : cover (ch_cmd_valid && kind == RTM_PASS_COPY && copy_a_du && !ch_cmd_target &&
                         ch_cmd_channel == RTM_COPY_BLOCK_WR);
    end
  end

endmodule
