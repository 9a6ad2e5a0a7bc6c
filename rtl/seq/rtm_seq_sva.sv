// Sequencer checker

module rtm_seq_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         s_desc_ready,
    input wire         m_cmpl_valid,
    input wire         m_cmpl_ready,
    input wire [223:0] m_cmpl_data,
    input wire         busy,
    input wire         halted,
    input wire         err_valid,
    input wire         ch_cmd_valid,
    input wire [  3:0] ch_cmd_channel,
    input wire [  9:0] ch_busy,
    input wire [191:0] pcfg,
    input wire         pass_start,
    input wire         pcfg_load,
    input wire         dma_abort,
    input wire         aborting
);

  // Take a job only when idle and not halted
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) s_desc_ready |-> !busy && !halted);
  a_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halted == err_valid);

  // Push records only from a running job
  a_cmpl_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmpl_valid |-> busy);

  // Program only idle channels, so passes never overlap
  a_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n) ch_cmd_valid |-> ch_cmd_channel < 4'd10);
  a_channel_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ch_cmd_valid |-> !ch_busy[ch_cmd_channel]);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> ch_busy == 10'd0);
  a_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ch_cmd_valid |-> busy);

  // Change pcfg only when loading a new pass, never with pass_start
  a_pcfg_load :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(pcfg) |-> $past(pcfg_load));
  a_pcfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> $stable(pcfg));

  // Abort the DMA for one clock
  a_dma_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dma_abort |=> !dma_abort);
  a_aborting_busy :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |-> busy);

  // Hold the record until taken
  a_cmpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmpl_valid && !m_cmpl_ready |=> m_cmpl_valid);
  a_cmpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmpl_valid && !m_cmpl_ready |=> $stable(
      m_cmpl_data
  ));

endmodule

bind rtm_seq rtm_seq_sva u_seq_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_desc_ready  (s_desc_ready),
    .m_cmpl_valid  (m_cmpl_valid),
    .m_cmpl_ready  (m_cmpl_ready),
    .m_cmpl_data   (m_cmpl_data),
    .busy          (busy),
    .halted        (halted),
    .err_valid     (err_valid),
    .ch_cmd_valid  (ch_cmd_valid),
    .ch_cmd_channel(ch_cmd_channel),
    .ch_busy       (ch_busy),
    .pcfg          (pcfg),
    .pass_start    (pass_start),
    .pcfg_load     (pcfg_load),
    .dma_abort     (dma_abort),
    .aborting      (aborting)
);
