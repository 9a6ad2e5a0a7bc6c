// Descriptor and completion queue proof harness

module rtm_csr_fv #(
    parameter integer PAGE      = 0,
    parameter integer DESC_LSB  = 0,
    parameter integer DESC_BITS = 32,
    parameter integer CMPL_WORD = 0
) (
    input wire         clk,
    input wire         rst_n,
    input wire         s_apb_psel,
    input wire         s_apb_penable,
    input wire         s_apb_pwrite,
    input wire [ 11:0] s_apb_paddr,
    input wire [ 31:0] s_apb_pwdata,
    input wire [  3:0] s_apb_pstrb,
    input wire [  2:0] s_apb_pprot,
    input wire [  1:0] m_desc_ready,
    input wire [  1:0] s_cmpl_valid,
    input wire [575:0] s_cmpl_data,
    input wire [  1:0] seq_busy,
    input wire [  1:0] seq_halted,
    input wire [  1:0] seq_aborting,
    input wire [  1:0] seq_preempted,
    input wire [  1:0] seq_saved,
    input wire [  1:0] seq_drained,
    input wire         seq_gdrained,
    input wire         seq_running,
    input wire         seq_run_ctx,
    input wire [  1:0] seq_mode,
    input wire [  1:0] err_valid,
    input wire [ 15:0] err_code,
    input wire [  7:0] err_channel,
    input wire [  3:0] err_resp,
    input wire [ 63:0] err_addr,
    input wire [  1:0] stray_pulse,
    input wire         mark_desc,
    input wire         mark_cmpl
);

  `include "rtm_defs.vh"

  localparam integer DEPTH = 8;
  localparam integer WAIT_MAX = 2;

  // Tracker states
  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_QUEUED = 2'd1;
  localparam [1:0] TRACK_DONE = 2'd2;

  // Register offsets and instance of the followed page
  localparam [11:0] BASE = PAGE * 12'h200;
`define FOLLOWED u_csr.g_page[PAGE].u_page

  wire [  31:0] s_apb_prdata;
  wire          s_apb_pready;
  wire          s_apb_pslverr;
  wire [   1:0] m_desc_valid;
  wire [1165:0] m_desc_data;
  wire [   7:0] m_desc_count;
  wire [   1:0] s_cmpl_ready;
  wire [   1:0] abort_cmd;
  wire [   1:0] err_clear_cmd;
  wire [   1:0] sched_mode;
  wire [   1:0] irq;

  rtm_csr u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_desc_valid (m_desc_valid),
      .m_desc_ready (m_desc_ready),
      .m_desc_data  (m_desc_data),
      .m_desc_count (m_desc_count),
      .s_cmpl_valid (s_cmpl_valid),
      .s_cmpl_ready (s_cmpl_ready),
      .s_cmpl_data  (s_cmpl_data),
      .abort_cmd    (abort_cmd),
      .err_clear_cmd(err_clear_cmd),
      .sched_mode   (sched_mode),
      .seq_busy     (seq_busy),
      .seq_halted   (seq_halted),
      .seq_aborting (seq_aborting),
      .seq_preempted(seq_preempted),
      .seq_saved    (seq_saved),
      .seq_drained  (seq_drained),
      .seq_gdrained (seq_gdrained),
      .seq_running  (seq_running),
      .seq_run_ctx  (seq_run_ctx),
      .seq_mode     (seq_mode),
      .err_valid    (err_valid),
      .err_code     (err_code),
      .err_channel  (err_channel),
      .err_resp     (err_resp),
      .err_addr     (err_addr),
      .stray_pulse  (stray_pulse),
      .irq          (irq)
  );

  // Start in reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Follow the APB protocol: an access phase comes after a setup phase or a
  // wait state, with the address and direction held
  reg        apb_open_reg;
  reg [11:0] apb_addr_reg;
  reg        apb_write_reg;
  always @(posedge clk) begin
    apb_open_reg  <= s_apb_psel & ~(s_apb_penable & s_apb_pready);
    apb_addr_reg  <= s_apb_paddr;
    apb_write_reg <= s_apb_pwrite;
  end

  always @(*) begin
    if (s_apb_psel && s_apb_penable)
      assume (past_valid_reg && apb_open_reg && s_apb_paddr == apb_addr_reg && s_apb_pwrite == apb_write_reg);
  end

  // The read decode sees the address of the transfer in its access phase
  always @(*) begin
    if (past_valid_reg && s_apb_psel && s_apb_penable)
      a_addr_held : assert (u_csr.addr_reg == s_apb_paddr);
  end

  // Decode the APB access as the specification defines it, for the followed
  // page, the other page and the global registers
  wire access = s_apb_psel & s_apb_penable & s_apb_pready;
  wire read = access & ~s_apb_pwrite;
  wire write = access & s_apb_pwrite;
  wire [1:0] commands;
  assign commands[0] = write & (s_apb_paddr == RTM_REG_CMD) & s_apb_pstrb[0];
  assign commands[1] = write & (s_apb_paddr == RTM_PAGE_STRIDE + RTM_REG_CMD) & s_apb_pstrb[0];
  wire global_abort = write & ((s_apb_paddr == RTM_REG_GCMD) ||
      (s_apb_paddr == RTM_PAGE_STRIDE + RTM_REG_GCMD)) & s_apb_pstrb[0] &
      s_apb_pwdata[RTM_GCMD_ABORT];
  wire [1:0] aborts = {2{global_abort}} | (commands & {2{s_apb_pwdata[RTM_CMD_ABORT]}});
  wire command = commands[PAGE];
  wire abort = aborts[PAGE];
  wire push = command & s_apb_pwdata[RTM_CMD_PUSH] & ~abort;
  wire pop = command & s_apb_pwdata[RTM_CMD_POP];

  // Run one job at a time per context and complete only a job that was
  // taken, as the sequencer does
  reg [1:0] job_reg;
  wire [1:0] takes = m_desc_valid & m_desc_ready;
  wire [1:0] completes = s_cmpl_valid & s_cmpl_ready;
  wire take = takes[PAGE];
  wire complete = completes[PAGE];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg <= 2'b00;
    end else begin
      job_reg <= (job_reg | takes) & ~completes;
    end
  end

  always @(*) begin
    assume ((job_reg & m_desc_ready) == 2'b00);
    assume ((~job_reg & s_cmpl_valid) == 2'b00);
  end

  // Count the entries of both queues
  reg [3:0] desc_held_reg;
  reg [3:0] cmpl_held_reg;
  wire desc_full = (desc_held_reg == DEPTH);
  wire push_taken = push & ~desc_full;
  wire push_refused = push & desc_full;
  wire pop_taken = pop & (cmpl_held_reg != 4'd0);
  wire room = ({1'b0, cmpl_held_reg} + {4'd0, job_reg[PAGE]}) < DEPTH;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      desc_held_reg <= 4'd0;
    end else begin
      desc_held_reg <= desc_held_reg + {3'd0, push_taken} - {3'd0, take};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmpl_held_reg <= 4'd0;
    end else begin
      cmpl_held_reg <= cmpl_held_reg + {3'd0, complete} - {3'd0, pop_taken};
    end
  end

  // Follow one arbitrary descriptor from its push to its take
  reg [1:0] desc_state_reg;
  reg [DESC_BITS-1:0] desc_data_reg;
  reg [3:0] desc_ahead_reg;
  wire desc_mark = push_taken & mark_desc & (desc_state_reg == TRACK_IDLE);
  wire desc_leave = take & (desc_state_reg == TRACK_QUEUED) & (desc_ahead_reg == 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_state_reg <= TRACK_IDLE;
    end else if (desc_leave) begin
      desc_state_reg <= TRACK_DONE;
    end else if (abort && desc_state_reg == TRACK_QUEUED) begin
      desc_state_reg <= TRACK_DONE;
    end else if (desc_mark) begin
      desc_state_reg <= TRACK_QUEUED;
      desc_data_reg  <= `FOLLOWED.desc_entry[DESC_LSB+:DESC_BITS];
      desc_ahead_reg <= desc_held_reg - {3'd0, take};
    end else if (take && desc_state_reg == TRACK_QUEUED) begin
      desc_ahead_reg <= desc_ahead_reg - 4'd1;
    end
  end

  // Follow one arbitrary record from the sequencer to its pop
  reg [1:0] cmpl_state_reg;
  reg [31:0] cmpl_data_reg;
  reg [3:0] cmpl_ahead_reg;
  wire cmpl_mark = complete & mark_cmpl & (cmpl_state_reg == TRACK_IDLE);
  wire cmpl_head = (cmpl_state_reg == TRACK_QUEUED) & (cmpl_ahead_reg == 4'd0);
  wire cmpl_leave = pop_taken & cmpl_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmpl_state_reg <= TRACK_IDLE;
    end else if (cmpl_leave) begin
      cmpl_state_reg <= TRACK_DONE;
    end else if (cmpl_mark) begin
      cmpl_state_reg <= TRACK_QUEUED;
      cmpl_data_reg  <= s_cmpl_data[PAGE*RTM_CMPL_W+CMPL_WORD*32+:32];
      cmpl_ahead_reg <= cmpl_held_reg - {3'd0, pop_taken};
    end else if (pop_taken && cmpl_state_reg == TRACK_QUEUED) begin
      cmpl_ahead_reg <= cmpl_ahead_reg - 4'd1;
    end
  end

  // Keep the overflow events as software sees them
  reg overflow_sticky_reg;
  reg overflow_raw_reg;
  wire sticky_clear = write & (s_apb_paddr == BASE + RTM_REG_STICKY) & s_apb_pstrb[0] &
      s_apb_pwdata[RTM_STICKY_OVERFLOW];
  wire raw_clear = write & (s_apb_paddr == BASE + RTM_REG_IRQ_RAW) & s_apb_pstrb[0] &
      s_apb_pwdata[RTM_IRQ_OVERFLOW];

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_sticky_reg <= 1'b0;
      overflow_raw_reg    <= 1'b0;
    end else begin
      overflow_sticky_reg <= push_refused | (overflow_sticky_reg & ~sticky_clear);
      overflow_raw_reg    <= push_refused | (overflow_raw_reg & ~raw_clear);
    end
  end

  // Count cycles the head of a descriptor queue with room is not offered
  reg [1:0] wait_reg;
  always @(posedge clk) begin
    if (!rst_n || abort || m_desc_valid[PAGE] || desc_held_reg == 4'd0 || !room) begin
      wait_reg <= 2'd0;
    end else if (wait_reg != 2'd3) begin
      wait_reg <= wait_reg + 2'd1;
    end
  end

  // Check the descriptor queue: refused pushes, offers and order
  wire [11:0] cq_offset = s_apb_paddr - BASE - RTM_REG_CQ_TAG;
  wire cq_register = (s_apb_paddr >= BASE + RTM_REG_CQ_TAG) &&
      (s_apb_paddr <= BASE + RTM_REG_CQ_PREEMPT_CYCLES) && (s_apb_paddr[1:0] == 2'd0);
  wire [3:0] cq_word = cq_offset[5:2];

  always @(*) begin
    if (past_valid_reg && rst_n) begin
      if (command) a_push_refused : assert (s_apb_pslverr == push_refused);
      a_desc_count : assert (desc_held_reg <= DEPTH);
      if (m_desc_valid[PAGE]) a_offer_held : assert (desc_held_reg != 4'd0);
      if (m_desc_valid[PAGE]) a_offer_room : assert (room);
      a_offer_shown : assert (wait_reg <= WAIT_MAX);
      a_desc_shown : assert (m_desc_count[PAGE*4+:4] == desc_held_reg);
      if (desc_leave)
        a_desc_order : assert (m_desc_data[PAGE*RTM_DESC_W+DESC_LSB+:DESC_BITS] == desc_data_reg);
      if (desc_state_reg == TRACK_QUEUED) a_desc_held : assert (desc_ahead_reg < desc_held_reg);
    end
  end

  // Check the completion queue: no record refused, the head shown, pops
  always @(*) begin
    if (past_valid_reg && rst_n) begin
      if (s_cmpl_valid[PAGE]) a_cmpl_taken : assert (s_cmpl_ready[PAGE]);
      a_cmpl_count : assert (cmpl_held_reg <= DEPTH);
      if (cmpl_state_reg == TRACK_QUEUED) a_cmpl_held : assert (cmpl_ahead_reg < cmpl_held_reg);
      if (read && cq_register && cmpl_held_reg == 4'd0) a_cq_empty : assert (s_apb_prdata == 32'd0);
      if (read && cq_register && cmpl_head && cq_word == CMPL_WORD)
        a_cq_head : assert (s_apb_prdata == cmpl_data_reg);
    end
  end

  // Keep the completion queue of a pop of an empty queue, to see it unchanged
  reg empty_pop_reg;
  reg [2:0] empty_rd_ptr_reg;
  reg [2:0] empty_wr_ptr_reg;
  always @(posedge clk) begin
    empty_pop_reg    <= rst_n & pop & (cmpl_held_reg == 4'd0) & ~complete;
    empty_rd_ptr_reg <= `FOLLOWED.u_cmpl_queue.g_flops.rd_ptr_reg;
    empty_wr_ptr_reg <= `FOLLOWED.u_cmpl_queue.g_flops.wr_ptr_reg;
  end

  always @(*) begin
    if (past_valid_reg && rst_n && empty_pop_reg) begin
      a_pop_empty : assert (`FOLLOWED.u_cmpl_queue.g_flops.count_reg == 4'd0 &&
                            `FOLLOWED.u_cmpl_queue.g_flops.rd_ptr_reg == empty_rd_ptr_reg &&
                            `FOLLOWED.u_cmpl_queue.g_flops.wr_ptr_reg == empty_wr_ptr_reg);
    end
  end

  // Check the counts and overflow bits that software reads
  always @(*) begin
    if (past_valid_reg && rst_n && read) begin
      if (s_apb_paddr == BASE + RTM_REG_STATUS) begin
        a_status_dq : assert (s_apb_prdata[RTM_STATUS_DQ_COUNT_LSB+:4] == desc_held_reg);
        a_status_cq : assert (s_apb_prdata[RTM_STATUS_CQ_COUNT_LSB+:4] == cmpl_held_reg);
      end
      if (s_apb_paddr == BASE + RTM_REG_STICKY)
        a_sticky : assert (s_apb_prdata[RTM_STICKY_OVERFLOW] == overflow_sticky_reg);
      if (s_apb_paddr == BASE + RTM_REG_IRQ_RAW)
        a_raw : assert (s_apb_prdata[RTM_IRQ_OVERFLOW] == overflow_raw_reg);
    end
  end

  // Locate the followed entries inside the queues. These relations make the
  // order checks inductive: a descriptor sits in the output registers, in the
  // RAM read in flight or in the RAM, and a record in its flop slot.
  wire [1:0] desc_out_count = `FOLLOWED.u_desc_queue.g_ram.out_count_reg;
  wire desc_pending = `FOLLOWED.u_desc_queue.g_ram.rd_pending_reg;
  wire [3:0] desc_ram_count = `FOLLOWED.u_desc_queue.g_ram.ram_count_reg;
  wire [3:0] desc_in_ram = desc_ahead_reg - {2'd0, desc_out_count} - {3'd0, desc_pending};
  wire [2:0] desc_ram_slot = `FOLLOWED.u_desc_queue.g_ram.rd_ptr_reg + desc_in_ram[2:0];
  wire desc_out_slot = `FOLLOWED.u_desc_queue.g_ram.out_head_reg ^ desc_ahead_reg[0];
  wire [2:0] cmpl_slot = `FOLLOWED.u_cmpl_queue.g_flops.rd_ptr_reg + cmpl_ahead_reg[2:0];
  wire [DEPTH-1:0] desc_ram_match;
  wire [DEPTH-1:0] cmpl_match;
  wire [1:0] desc_out_match;

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      assign desc_ram_match[slot] = (desc_ram_slot != slot) ||
          (`FOLLOWED.u_desc_queue.g_ram.u_ram.g_array.mem[slot][DESC_LSB+:DESC_BITS] == desc_data_reg);
      assign cmpl_match[slot] = (cmpl_slot != slot) ||
          (`FOLLOWED.u_cmpl_queue.g_flops.mem[slot][CMPL_WORD*32+:32] == cmpl_data_reg);
    end
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_out
      assign desc_out_match[slot] = (desc_out_slot != slot) ||
          (`FOLLOWED.u_desc_queue.g_ram.out_data_reg[slot][DESC_LSB+:DESC_BITS] == desc_data_reg);
    end
  endgenerate

  wire desc_located = (desc_ahead_reg < {2'd0, desc_out_count}) ? desc_out_match[desc_out_slot] :
      (desc_pending && desc_ahead_reg == {2'd0, desc_out_count}) ?
      (`FOLLOWED.u_desc_queue.g_ram.u_ram.rd_data[DESC_LSB+:DESC_BITS] == desc_data_reg) :
      desc_ram_match[desc_ram_slot];

  always @(*) begin
    if (past_valid_reg && rst_n) begin
      a_desc_fill : assert (`FOLLOWED.u_desc_queue.g_ram.count_reg == desc_held_reg &&
                            desc_ram_count + {3'd0, desc_pending} + {2'd0, desc_out_count} ==
                            desc_held_reg);
      a_cmpl_fill : assert (`FOLLOWED.u_cmpl_queue.g_flops.count_reg == cmpl_held_reg);
      a_desc_bounds : assert (desc_ram_count <= DEPTH && desc_out_count <= 2'd2);
      a_desc_pointers : assert (`FOLLOWED.u_desc_queue.g_ram.wr_ptr_reg ==
                                `FOLLOWED.u_desc_queue.g_ram.rd_ptr_reg + desc_ram_count[2:0]);
      a_cmpl_pointers : assert (`FOLLOWED.u_cmpl_queue.g_flops.wr_ptr_reg ==
                                `FOLLOWED.u_cmpl_queue.g_flops.rd_ptr_reg + cmpl_held_reg[2:0]);
      a_claim : assert (`FOLLOWED.inflight_reg == job_reg[PAGE] &&
                        {1'b0, cmpl_held_reg} + {4'd0, job_reg[PAGE]} <= DEPTH);
      a_events : assert (`FOLLOWED.sticky_reg[RTM_STICKY_OVERFLOW] == overflow_sticky_reg &&
                         `FOLLOWED.irq_raw_reg[RTM_IRQ_OVERFLOW] == overflow_raw_reg);
      if (wait_reg != 2'd0) a_wait_read : assert (desc_out_count != 2'd0 || desc_pending);
      if (wait_reg == 2'd2) a_wait_out : assert (desc_out_count != 2'd0);
      if (desc_state_reg == TRACK_QUEUED) a_desc_located : assert (desc_located);
      if (cmpl_state_reg == TRACK_QUEUED) a_cmpl_located : assert (cmpl_match[cmpl_slot]);
    end
  end

  // Keep the scheduling mode as software writes it through either mirror
  wire sched_write = write & ((s_apb_paddr == RTM_REG_SCHED) ||
      (s_apb_paddr == RTM_PAGE_STRIDE + RTM_REG_SCHED)) & s_apb_pstrb[0];
  wire sched_refused = sched_write & (s_apb_pwdata[1:0] == 2'd3);
  reg [1:0] sched_reg;
  reg [1:0] abort_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_reg <= RTM_SCHED_EQUAL;
      abort_reg <= 2'b00;
    end else begin
      if (sched_write && !sched_refused) sched_reg <= s_apb_pwdata[1:0];
      abort_reg <= aborts;
    end
  end

  // Check the global registers from both pages and the abort pulses
  wire global_read = read & (s_apb_paddr[11:10] == 2'd0);
  wire [11:0] global_offset = s_apb_paddr & 12'h1FF;

  always @(*) begin
    if (past_valid_reg && rst_n) begin
      a_sched : assert (sched_mode == sched_reg && u_csr.sched_reg == sched_reg);
      a_aborts : assert (abort_cmd == abort_reg);
      if (sched_write) a_sched_refused : assert (s_apb_pslverr == sched_refused);
      if (global_read && global_offset == RTM_REG_SCHED)
        a_sched_read : assert (s_apb_prdata == {30'd0, sched_reg} && !s_apb_pslverr);
      if (global_read && global_offset == RTM_REG_ID)
        a_id_read : assert (s_apb_prdata == RTM_ID_VALUE && !s_apb_pslverr);
      if (global_read && global_offset == RTM_REG_GCMD)
        a_gcmd_read : assert (s_apb_prdata == 32'd0 && !s_apb_pslverr);
      if (global_read && global_offset == RTM_REG_GSTATUS)
        a_gstatus_read : assert (s_apb_prdata == {22'd0, seq_mode, seq_saved, seq_preempted, 1'b0,
                                                  seq_run_ctx, seq_running, seq_gdrained});
      if (access && s_apb_paddr[11:10] != 2'd0)
        a_outside : assert (s_apb_pslverr && s_apb_prdata == 32'd0);
    end
  end

  // Show a refused push, both queues full, a followed entry leaving each, a
  // refused mode, a global abort and both contexts taking a job at once
  always @(*) begin
    if (past_valid_reg && rst_n) begin
      c_refused : cover (push_refused && take);
      c_pop_empty : cover (pop && cmpl_held_reg == 4'd0 && complete);
      c_desc_out : cover (desc_leave && desc_ahead_reg == 4'd0 && desc_held_reg == DEPTH);
      c_cmpl_out : cover (cmpl_leave && cmpl_held_reg == DEPTH);
      c_sched_refused : cover (sched_refused && sched_reg == RTM_SCHED_CTX1_HIGH);
      c_global_abort : cover (global_abort && desc_held_reg == DEPTH && job_reg == 2'b11);
      c_both_taken : cover (takes == 2'b11 && desc_state_reg == TRACK_QUEUED);
    end
  end

`undef FOLLOWED

endmodule
