// Descriptor and completion queue checker of a register page

module rtm_csr_queue_sva #(
    parameter integer DESC_W = 583,
    parameter integer CMPL_W = 288,
    parameter integer DEPTH  = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              cmd_push,
    input wire              cmd_pop,
    input wire              cmd_abort,
    input wire              refused,
    input wire [DESC_W-1:0] desc_entry,
    input wire              m_desc_valid,
    input wire              m_desc_ready,
    input wire [DESC_W-1:0] m_desc_data,
    input wire              s_cmpl_valid,
    input wire              s_cmpl_ready,
    input wire [CMPL_W-1:0] s_cmpl_data,
    input wire [CMPL_W-1:0] cq_head,
    input wire [       3:0] dq_count,
    input wire [       3:0] cq_count
);

  wire take = m_desc_valid & m_desc_ready;
  wire complete = s_cmpl_valid & s_cmpl_ready;

  // Model both queues
  reg [DESC_W-1:0] desc_mem[0:DEPTH-1];
  reg [CMPL_W-1:0] cmpl_mem[0:DEPTH-1];
  integer desc_head;
  integer desc_held;
  integer cmpl_head;
  integer cmpl_held;

  wire desc_full = (desc_held == DEPTH);
  wire cmpl_empty = (cmpl_held == 0);
  wire [DESC_W-1:0] desc_model_head = desc_mem[desc_head];
  wire [CMPL_W-1:0] cmpl_model_head = cmpl_mem[cmpl_head];

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_head <= 0;
      desc_held <= 0;
      cmpl_head <= 0;
      cmpl_held <= 0;
    end else begin
      if (cmd_abort) begin
        desc_head <= 0;
        desc_held <= 0;
      end else begin
        if (cmd_push && !desc_full) begin
          desc_mem[(desc_head+desc_held)%DEPTH] <= desc_entry;
        end
        if (take) begin
          desc_head <= (desc_head + 1) % DEPTH;
        end
        desc_held <= desc_held + ((cmd_push && !desc_full) ? 1 : 0) - (take ? 1 : 0);
      end
      if (complete) begin
        cmpl_mem[(cmpl_head+cmpl_held)%DEPTH] <= s_cmpl_data;
      end
      if (cmd_pop && !cmpl_empty) begin
        cmpl_head <= (cmpl_head + 1) % DEPTH;
      end
      cmpl_held <= cmpl_held + (complete ? 1 : 0) - ((cmd_pop && !cmpl_empty) ? 1 : 0);
    end
  end

  // Refuse a push exactly when the queue was full before it
  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> refused == desc_full);

  // Keep the counts of the model
  a_dq_count :
  assert property (@(posedge clk) disable iff (!rst_n) {28'd0, dq_count} == desc_held);
  a_cq_count :
  assert property (@(posedge clk) disable iff (!rst_n) {28'd0, cq_count} == cmpl_held);

  // Hand out descriptors in push order, each once
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> desc_held != 0);
  a_desc_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> m_desc_data == desc_model_head);

  // Show the oldest record, or zeros when none is held
  a_cq_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_head == (cmpl_empty ? {CMPL_W{1'b0}} : cmpl_model_head));

  // Ignore a pop of an empty queue
  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pop && cmpl_empty && !complete |=> cq_count == 4'd0);

endmodule

bind rtm_csr_page rtm_csr_queue_sva #(
    .DESC_W(RTM_DESC_W),
    .CMPL_W(RTM_CMPL_W),
    .DEPTH (RTM_DQ_DEPTH)
) u_csr_queue_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd_push    (cmd_push),
    .cmd_pop     (cmd_pop),
    .cmd_abort   (cmd_abort),
    .refused     (wr_refused),
    .desc_entry  (desc_entry),
    .m_desc_valid(m_desc_valid),
    .m_desc_ready(m_desc_ready),
    .m_desc_data (m_desc_data),
    .s_cmpl_valid(s_cmpl_valid),
    .s_cmpl_ready(s_cmpl_ready),
    .s_cmpl_data (s_cmpl_data),
    .cq_head     (cq_head),
    .dq_count    (dq_count),
    .cq_count    (cq_count)
);
