// Single-port RAM wrapper

module rtm_ram_1p #(
    parameter integer DATA_W = 64,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wr_data,
    output reg  [DATA_W-1:0] rd_data
);

  // Behavioural array, mapped to a macro in synthesis
  reg [DATA_W-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
    end
  end

endmodule
