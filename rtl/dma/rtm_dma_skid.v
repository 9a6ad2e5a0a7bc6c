// Registered pipeline stage with a skid register

module rtm_dma_skid #(
    parameter integer DATA_W = 32
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_valid,
    output wire              s_ready,
    input  wire [DATA_W-1:0] s_data,
    output wire              m_valid,
    input  wire              m_ready,
    output wire [DATA_W-1:0] m_data
);

  reg               out_valid_reg;
  reg  [DATA_W-1:0] out_data_reg;
  reg               skid_valid_reg;
  reg  [DATA_W-1:0] skid_data_reg;

  wire              push = s_valid & ~skid_valid_reg;
  wire              advance = m_ready | ~out_valid_reg;

  assign s_ready = ~skid_valid_reg;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

  // Track occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (advance) begin
      out_valid_reg  <= skid_valid_reg | push;
      skid_valid_reg <= 1'b0;
    end else if (push) begin
      skid_valid_reg <= 1'b1;
    end
  end

  // Move payload
  always @(posedge clk) begin
    if (advance) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (!advance && push) begin
      skid_data_reg <= s_data;
    end
  end

endmodule
