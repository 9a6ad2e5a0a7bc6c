// Register page checker

`include "rtm_widths.vh"

module rtm_csr_page_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         m_desc_valid,
    input wire         m_desc_ready,
    input wire [`RTM_DESC_W-1:0] m_desc_data,
    input wire [  3:0] m_desc_count,
    input wire         s_cmpl_valid,
    input wire         s_cmpl_ready,
    input wire         abort_cmd,
    input wire         err_clear_cmd,
    input wire         abort_all,
    input wire         desc_clear,
    input wire         wr_valid,
    input wire         wr_refused,
    input wire [  3:0] dq_count,
    input wire [  3:0] cq_count,
    input wire         inflight,
    input wire [ 31:0] irq_raw,
    input wire [ 31:0] irq_en,
    input wire         irq
);

  // Keep queue counts in range
  a_dq_count :
  assert property (@(posedge clk) disable iff (!rst_n) dq_count <= 4'd8);
  a_cq_count :
  assert property (@(posedge clk) disable iff (!rst_n) cq_count <= 4'd8);
  a_desc_count :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_count == dq_count);

  // Offer a job only with room for its record, so a record is never refused
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid |-> ({1'b0, cq_count} + {4'd0, inflight}) < 5'd8);
  a_cmpl_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmpl_valid |-> s_cmpl_ready);
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid && m_desc_ready |-> !inflight);

  // Refuse only a write to this page
  a_refused_own :
  assert property (@(posedge clk) disable iff (!rst_n) wr_refused |-> wr_valid);

  // Pulse commands for one clock, the global abort as well
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abort_cmd |=> !abort_cmd);
  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) err_clear_cmd |=> !err_clear_cmd);
  a_abort_all :
  assert property (@(posedge clk) disable iff (!rst_n) abort_all |=> abort_cmd && dq_count == 4'd0);

  // Register the interrupt line
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(irq_raw & irq_en)));

  // Hold the descriptor until taken, except when an abort empties the queue
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n || desc_clear)
      m_desc_valid && !m_desc_ready |=> m_desc_valid);
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || desc_clear)
      m_desc_valid && !m_desc_ready |=> $stable(
      m_desc_data
  ));

endmodule

bind rtm_csr_page rtm_csr_page_sva u_page_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_desc_valid (m_desc_valid),
    .m_desc_ready (m_desc_ready),
    .m_desc_data  (m_desc_data),
    .m_desc_count (m_desc_count),
    .s_cmpl_valid (s_cmpl_valid),
    .s_cmpl_ready (s_cmpl_ready),
    .abort_cmd    (abort_cmd),
    .err_clear_cmd(err_clear_cmd),
    .abort_all    (abort_all),
    .desc_clear   (cmd_abort),
    .wr_valid     (wr_valid),
    .wr_refused   (wr_refused),
    .dq_count     (dq_count),
    .cq_count     (cq_count),
    .inflight     (inflight_reg),
    .irq_raw      (irq_raw_reg),
    .irq_en       (irq_en_reg),
    .irq          (irq)
);
