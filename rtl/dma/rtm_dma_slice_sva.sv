// Read stream slice checker

module rtm_dma_slice_sva #(
    parameter integer DATA_W = 32
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              s_valid,
    input wire              s_ready,
    input wire [DATA_W-1:0] s_data,
    input wire              m_valid,
    input wire              m_ready,
    input wire [DATA_W-1:0] m_data
);

  wire push = s_valid & s_ready;
  wire pop = m_valid & m_ready;

  // Model the two entries
  reg [DATA_W-1:0] model_mem[0:1];
  reg model_head;
  integer model_held;

  // Keep the head word a signal of its own, so that the assertion samples one word
  wire [DATA_W-1:0] model_head_word /* verilator public_flat_rd */ = model_mem[model_head];
  wire model_tail = model_head ^ (model_held == 1);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      model_head <= 1'b0;
      model_held <= 0;
    end else begin
      if (push) begin
        model_mem[model_tail] <= s_data;
      end
      if (pop) begin
        model_head <= ~model_head;
      end
      model_held <= model_held + (push ? 1 : 0) - (pop ? 1 : 0);
    end
  end

  // Check occupancy and flags
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n || clear) model_held >= 0 && model_held <= 2);
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n || clear) m_valid == (model_held != 0));
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n || clear) s_ready == (model_held != 2));

  // Hold the beat on offer until it is taken
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      m_valid && !m_ready |=> m_valid && $stable(m_data));

  // Check beats leave once each and in order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear) pop |-> m_data == model_head_word);

  // A consumer that keeps ready high never finds the slice full
  a_rate :
  assert property (@(posedge clk) disable iff (!rst_n || clear) m_ready |=> s_ready);

endmodule

bind rtm_dma_slice rtm_dma_slice_sva #(
    .DATA_W(DATA_W)
) u_slice_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
