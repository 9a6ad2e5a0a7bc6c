// FIFO occupancy and ordering checker

module rtm_fifo_sva #(
    parameter integer DATA_W  = 32,
    parameter integer DEPTH   = 16,
    parameter integer CNT_W   = 5,
    parameter integer USE_RAM = 0
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              s_valid,
    input wire              s_ready,
    input wire [DATA_W-1:0] s_data,
    input wire              m_valid,
    input wire              m_ready,
    input wire [DATA_W-1:0] m_data,
    input wire [ CNT_W-1:0] count
);

  // Check from the first reset edge on. A chain of a two-chain build takes
  // its reset from a flop of rtm_iter, which powers up at any level.
  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  wire unchecked = !rst_n || !reset_seen_reg;

  // The RAM variant shows a new head at most this many clocks late
  localparam integer WAIT_MAX = (USE_RAM != 0) ? 2 : 0;

  wire push = s_valid & s_ready;
  wire pop = m_valid & m_ready;

  // Model the queue
  reg [DATA_W-1:0] model_mem[0:DEPTH-1];
  integer model_head;
  integer model_held;
  integer wait_cycles;

  // Keep the head word a signal of its own, so that the assertion samples
  // one word. Verilator folds a plain wire into the property and then copies
  // the whole model every time step.
  wire [DATA_W-1:0] model_head_word /* verilator public_flat_rd */ = model_mem[model_head];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      model_head  <= 0;
      model_held  <= 0;
      wait_cycles <= 0;
    end else begin
      if (push) begin
        model_mem[(model_head+model_held)%DEPTH] <= s_data;
      end
      if (pop) begin
        model_head <= (model_head + 1) % DEPTH;
      end
      model_held  <= model_held + (push ? 1 : 0) - (pop ? 1 : 0);
      wait_cycles <= (m_valid || model_held == 0) ? 0 : wait_cycles + 1;
    end
  end

  // Check occupancy and flags
  a_count :
  assert property (@(posedge clk) disable iff (unchecked || clear)
      {{(32 - CNT_W) {1'b0}}, count} == model_held);
  a_full_not_ready :
  assert property (@(posedge clk) disable iff (unchecked || clear)
      model_held == DEPTH |-> !s_ready);
  a_room_ready :
  assert property (@(posedge clk) disable iff (unchecked || clear) model_held < DEPTH |-> s_ready);
  a_empty_not_valid :
  assert property (@(posedge clk) disable iff (unchecked || clear) model_held == 0 |-> !m_valid);
  a_head_shown :
  assert property (@(posedge clk) disable iff (unchecked || clear) wait_cycles <= WAIT_MAX);

  // Check words leave in push order
  a_order :
  assert property (@(posedge clk) disable iff (unchecked || clear)
      pop |-> m_data == model_head_word);

endmodule

bind rtm_fifo rtm_fifo_sva #(
    .DATA_W (DATA_W),
    .DEPTH  (DEPTH),
    .CNT_W  (CNT_W),
    .USE_RAM(USE_RAM)
) u_fifo_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
