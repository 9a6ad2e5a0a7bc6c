// Sequencer checker

`include "rtm_widths.vh"

module rtm_seq_sva #(
    parameter integer STAGES   = 32,
    parameter integer CHAINS   = 1,
    parameter integer CHAIN_W  = 960,
    parameter integer STRIPE_W = 960,
    parameter integer SPAD_EN  = 1,
    parameter integer SPAD_KIB = 512
) (
    input wire         clk,
    input wire         rst_n,
    input wire [  1:0] s_desc_ready,
    input wire [  1:0] m_cmpl_valid,
    input wire [  1:0] m_cmpl_ready,
    input wire [`RTM_NUM_CTX*`RTM_CMPL_W-1:0] m_cmpl_data,
    input wire [  1:0] busy,
    input wire [  1:0] halted,
    input wire [  1:0] err_valid,
    input wire         ch_cmd_valid,
    input wire [  3:0] ch_cmd_channel,
    input wire [ 31:0] ch_cmd_base,
    input wire [ 15:0] ch_cmd_row_bytes,
    input wire [ 11:0] ch_cmd_rows,
    input wire [ 31:0] ch_cmd_stride,
    input wire         ch_cmd_target,
    input wire [ 10:0] ch_busy,
    input wire [ 11:0] level_width,
    input wire [`RTM_PCFG_W-1:0] pcfg,
    input wire         pass_start,
    input wire         pcfg_load,
    input wire         dma_abort,
    input wire         dma_copy,
    input wire [  1:0] aborting,
    input wire         run_ctx,
    input wire [  1:0] preempted,
    input wire [  1:0] saved,
    input wire [  1:0] image_live,
    input wire [  1:0] launch,
    input wire [  1:0] copy,
    input wire [  1:0] restore,
    input wire [  1:0] yielded
);

  // The shared definitions hold many constants this checker does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Note the reset level at the previous edge. A property that compares with
  // a past value is disabled while it is low, because at the first edge after
  // a reset the past sample holds the state from before the reset edge.
  reg running_reg;

  initial running_reg = 1'b0;

  always @(posedge clk) running_reg <= rst_n;

  // Take a job only when idle and not halted
  a_take_idle_0 :
  assert property (@(posedge clk) disable iff (!rst_n) s_desc_ready[0] |-> !busy[0] && !halted[0]);
  a_take_idle_1 :
  assert property (@(posedge clk) disable iff (!rst_n) s_desc_ready[1] |-> !busy[1] && !halted[1]);
  a_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halted == err_valid);

  // Push records only from a job of the context
  a_cmpl_busy_0 :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmpl_valid[0] |-> busy[0]);
  a_cmpl_busy_1 :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmpl_valid[1] |-> busy[1]);

  // Program only idle channels, so passes never overlap
  a_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) ch_cmd_valid |-> ch_cmd_channel < 4'd11);
  a_channel_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ch_cmd_valid |-> !ch_busy[ch_cmd_channel]);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> ch_busy == 11'd0);
  a_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ch_cmd_valid |-> busy[run_ctx]);

  // Start one pass at a time, before its commands
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |=> !pass_start);
  a_start_before_cmds :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !ch_cmd_valid);

  // Aim at the scratchpad only when built, and only inside it
  localparam longint SPAD_BYTES = longint'(SPAD_KIB) * 1024;

  a_spad_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_cmd_valid && (SPAD_EN == 0) |-> !ch_cmd_target);
  a_spad_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_cmd_valid && ch_cmd_target && ch_cmd_rows != 12'd0 |->
      longint'(ch_cmd_base) + (longint'(ch_cmd_rows) - 64'd1) * longint'(ch_cmd_stride) +
      longint'(ch_cmd_row_bytes) <= SPAD_BYTES);

  // Keep every stripe window inside its level, with the core inside the window
  wire        striped = pcfg[RTM_PCFG_STRIPED_BIT];
  wire [11:0] window_width = pcfg[RTM_PCFG_WIDTH_LSB+:12];
  wire [11:0] window_start = pcfg[RTM_PCFG_SX0_LSB+:12];
  wire [11:0] core_width = pcfg[RTM_PCFG_SW_LSB+:12];
  wire [11:0] core_lo = pcfg[RTM_PCFG_CORE_LO_LSB+:12];
  wire [11:0] core_hi = pcfg[RTM_PCFG_CORE_HI_LSB+:12];

  a_stripe_in_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && striped |-> 13'(window_start) + 13'(window_width) <= 13'(level_width));
  a_stripe_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && striped |-> window_width <= 12'(STRIPE_W) && core_width != 12'd0);
  a_stripe_core :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && striped |->
      core_lo + core_width - 12'd1 == core_hi && core_hi < window_width);
  a_stripe_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && striped && (STRIPE_W % 8 == 0) && (STAGES % 8 == 0) |->
      window_start[2:0] == 3'd0 && (window_start + core_lo) % 12'(STRIPE_W - 2 * STAGES) == 0);

  // Divide only iterating passes of a two-chain build, at a beat of the
  // level, with both cores non-empty and both column ranges inside a chain
  wire        split = pcfg[RTM_PCFG_SPLIT_BIT];
  wire [11:0] cut = pcfg[RTM_PCFG_CUT_LSB+:12];
  wire [ 2:0] pass_kind = pcfg[RTM_PCFG_KIND_LSB+:3];
  wire [11:0] own_lo = striped ? core_lo : 12'd0;
  wire [11:0] own_hi = striped ? core_hi : window_width - 12'd1;
  wire [12:0] near_end = 13'(cut) + 13'(STAGES);
  wire [12:0] far_begin = (cut > 12'(STAGES)) ? 13'(cut) - 13'(STAGES) : 13'd0;

  a_split_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && split |-> CHAINS == 2 && window_width > 12'd8 &&
      pass_kind inside {RTM_PASS_SOLVE0, RTM_PASS_SOLVE, RTM_PASS_FINAL});
  a_split_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && split |-> cut[2:0] == 3'd0 && (window_start + cut) % 12'd8 == 12'd0 &&
      cut > own_lo && cut <= own_hi);
  a_split_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start && split |->
      (near_end > 13'(window_width) || near_end <= 13'(CHAIN_W)) &&
      13'(window_width) - far_begin <= 13'(CHAIN_W));
  a_split_clear :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start && !split |-> cut == 12'd0);

  // Change pcfg only when loading a new pass, never with pass_start
  a_pcfg_load :
  assert property (@(posedge clk) disable iff (!rst_n || !running_reg)
      !$stable(pcfg) |-> $past(pcfg_load));
  a_pcfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !running_reg) pass_start |-> $stable(pcfg));

  // Abort the DMA for one clock
  a_dma_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dma_abort |=> !dma_abort);
  a_aborting_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (aborting & ~busy) == 2'b00);

  // Hold the record until taken
  a_cmpl_held_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmpl_valid[0] && !m_cmpl_ready[0] |=> m_cmpl_valid[0] && $stable(
      m_cmpl_data[0+:RTM_CMPL_W]
  ));
  a_cmpl_held_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmpl_valid[1] && !m_cmpl_ready[1] |=> m_cmpl_valid[1] && $stable(
      m_cmpl_data[RTM_CMPL_W+:RTM_CMPL_W]
  ));

  // Switch contexts only at a pass boundary with nothing outstanding: after
  // the owner gave up the engine or ended its job. The owner is indexed two
  // edges back, so the check also skips the second edge after a reset.
  a_switch_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !running_reg) $past(
      running_reg
  ) && !$stable(
      run_ctx
  ) |-> $past(
      ch_busy
  ) == 11'd0 && !$past(
      ch_cmd_valid
  ) && (!$past(
      busy[$past(run_ctx)]
  ) || $past(
      yielded[$past(run_ctx)]
  )));

  // Never run a pass of a context that is not the owner
  a_launch_owner :
  assert property (@(posedge clk) disable iff (!rst_n) launch[~run_ctx] == 1'b0);

  // Resume a preempted job before any new descriptor of its context
  a_preempted_first :
  assert property (@(posedge clk) disable iff (!rst_n) (s_desc_ready & preempted) == 2'b00);

  // Keep a live image saved while its job is preempted, so that no pass of
  // the other context writes over it
  a_image_saved :
  assert property (@(posedge clk) disable iff (!rst_n) (preempted & image_live & ~saved) == 2'b00);

  // Restore a saved image before the next pass of its job
  a_restore_first_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch[0] && saved[0] |-> copy[0] && restore[0]);
  a_restore_first_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch[1] && saved[1] |-> copy[1] && restore[1]);

  // Copy only between the image planes, and never start the datapath for it
  a_copy_channels :
  assert property (@(posedge clk) disable iff (!rst_n)
      ch_cmd_valid && dma_copy |->
      ch_cmd_channel inside {RTM_COPY_BLOCK_RD, RTM_COPY_BLOCK_WR, RTM_COPY_FLOW_RD,
                             RTM_COPY_FLOW_WR});
  a_copy_no_start :
  assert property (@(posedge clk) disable iff (!rst_n || !running_reg)
      pass_start |-> !$past(dma_copy));

endmodule

bind rtm_seq rtm_seq_sva #(
    .STAGES  (STAGES),
    .CHAINS  (CHAINS),
    .CHAIN_W (CHAIN_W),
    .STRIPE_W(STRIPE_W),
    .SPAD_EN (SPAD_EN),
    .SPAD_KIB(SPAD_KIB)
) u_seq_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_desc_ready    (s_desc_ready),
    .m_cmpl_valid    (m_cmpl_valid),
    .m_cmpl_ready    (m_cmpl_ready),
    .m_cmpl_data     (m_cmpl_data),
    .busy            (busy),
    .halted          (halted),
    .err_valid       (err_valid),
    .ch_cmd_valid    (ch_cmd_valid),
    .ch_cmd_channel  (ch_cmd_channel),
    .ch_cmd_base     (ch_cmd_base),
    .ch_cmd_row_bytes(ch_cmd_row_bytes),
    .ch_cmd_rows     (ch_cmd_rows),
    .ch_cmd_stride   (ch_cmd_stride),
    .ch_cmd_target   (ch_cmd_target),
    .ch_busy         (ch_busy),
    .level_width     (w_here),
    .pcfg            (pcfg),
    .pass_start      (pass_start),
    .pcfg_load       (run_pcfg_load),
    .dma_abort       (dma_abort),
    .dma_copy        (dma_copy),
    .aborting        (aborting),
    .run_ctx         (run_ctx),
    .preempted       (preempted),
    .saved           (saved),
    .image_live      (image_live),
    .launch          (launch),
    .copy            (copy),
    .restore         (restore),
    .yielded         (yielded)
);
