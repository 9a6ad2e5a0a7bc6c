// Read stream register slice

module rtm_dma_slice #(
    parameter integer DATA_W = 32
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              s_valid,
    output wire              s_ready,
    input  wire [DATA_W-1:0] s_data,
    output wire              m_valid,
    input  wire              m_ready,
    output wire [DATA_W-1:0] m_data
);

  reg               valid_reg;
  reg               ready_reg;
  reg               wr_ptr_reg;
  reg               rd_ptr_reg;
  reg  [DATA_W-1:0] entry0_reg;
  reg  [DATA_W-1:0] entry1_reg;

  wire              push = s_valid & ready_reg;
  wire              pop = valid_reg & m_ready;

  assign s_ready = ready_reg;
  assign m_valid = valid_reg;
  assign m_data  = rd_ptr_reg ? entry1_reg : entry0_reg;

  // Track occupancy. Valid low is empty, ready low is full, and both high is one beat. The
  // consumer's ready reaches only these flops and the read pointer, never the entries.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg  <= 1'b0;
      ready_reg  <= 1'b1;
      wr_ptr_reg <= 1'b0;
      rd_ptr_reg <= 1'b0;
    end else begin
      valid_reg  <= push | ~ready_reg | (valid_reg & ~m_ready);
      ready_reg  <= ~valid_reg | m_ready | (ready_reg & ~s_valid);
      wr_ptr_reg <= wr_ptr_reg ^ push;
      rd_ptr_reg <= rd_ptr_reg ^ pop;
    end
  end

  // Write the entry under the write pointer
  always @(posedge clk) begin
    if (push && !wr_ptr_reg) begin
      entry0_reg <= s_data;
    end
    if (push && wr_ptr_reg) begin
      entry1_reg <= s_data;
    end
  end

endmodule
