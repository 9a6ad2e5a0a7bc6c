// Scratchpad bank

module rtm_spad_bank #(
    parameter integer BANK_W = 2,
    parameter integer DEPTH  = 4096,
    parameter integer ROW_W  = 12,
    parameter integer ADDR_W = 14,
    parameter integer DATA_W = 256,
    parameter integer READS  = 6,
    parameter integer WRITES = 5
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [         READS+WRITES-1:0] grant,
    // The bank bits and the bits above the bank depth are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [(READS+WRITES)*ADDR_W-1:0] req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        WRITES*DATA_W-1:0] wr_data,
    output wire [                READS-1:0] rd_reader,
    output wire [               DATA_W-1:0] rd_data
);

  localparam integer REQS = READS + WRITES;

  // Granted request, one cycle after the grant
  reg                  access_reg;
  reg                  write_reg;
  reg     [ READS-1:0] reader_reg;
  reg     [ ROW_W-1:0] row_reg;
  reg     [DATA_W-1:0] data_reg;
  reg     [ ROW_W-1:0] row_next;
  reg     [DATA_W-1:0] data_next;

  // Read in the RAM, two cycles after the grant
  reg     [ READS-1:0] out_reader_reg;

  // Mux the address and the write data of the winner
  integer              i;
  always @(*) begin
    row_next  = {ROW_W{1'b0}};
    data_next = {DATA_W{1'b0}};
    for (i = 0; i < REQS; i = i + 1) begin
      row_next = row_next | (req_addr[i*ADDR_W+BANK_W+:ROW_W] & {ROW_W{grant[i]}});
    end
    for (i = 0; i < WRITES; i = i + 1) begin
      data_next = data_next | (wr_data[i*DATA_W+:DATA_W] & {DATA_W{grant[READS+i]}});
    end
  end

  // Register the granted request
  always @(posedge clk) begin
    if (!rst_n) begin
      access_reg <= 1'b0;
      write_reg  <= 1'b0;
      reader_reg <= {READS{1'b0}};
    end else begin
      access_reg <= (grant != {REQS{1'b0}});
      write_reg  <= (grant[REQS-1:READS] != {WRITES{1'b0}});
      reader_reg <= grant[READS-1:0];
    end
  end

  always @(posedge clk) begin
    if (grant != {REQS{1'b0}}) begin
      row_reg <= row_next;
    end
    if (grant[REQS-1:READS] != {WRITES{1'b0}}) begin
      data_reg <= data_next;
    end
  end

  // Access the bank
  rtm_ram_1p #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk    (clk),
      .en     (access_reg),
      .we     (write_reg),
      .addr   (row_reg),
      .wr_data(data_reg),
      .rd_data(rd_data)
  );

  // Follow the read to the output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      out_reader_reg <= {READS{1'b0}};
    end else begin
      out_reader_reg <= reader_reg;
    end
  end

  assign rd_reader = out_reader_reg;

endmodule
