// Two-pixel write, one-pixel read FIFO

module rtm_iter_pair_fifo #(
    parameter integer DATA_W = 96,
    parameter integer DEPTH  = 256
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // The second pixel is written only with the first
    input  wire              s_first,
    input  wire              s_second,
    input  wire [DATA_W-1:0] s_first_data,
    input  wire [DATA_W-1:0] s_second_data,
    output wire              s_room_one,
    output wire              s_room_two,

    output wire              m_valid,
    input  wire              m_ready,
    output wire [DATA_W-1:0] m_data
);

  localparam integer BANK_DEPTH = (DEPTH + 1) / 2;
  localparam integer BANK_CNT_W = $clog2(BANK_DEPTH + 1);

  // Consecutive pixels alternate between the banks, so a pair always
  // writes both
  reg wr_bank_reg;
  reg rd_bank_reg;

  wire [1:0] bank_s_valid;
  wire [1:0] bank_s_ready;
  wire [DATA_W-1:0] bank_s_data[0:1];
  wire [1:0] bank_m_valid;
  wire [1:0] bank_m_ready;
  wire [DATA_W-1:0] bank_m_data[0:1];
  // verilator lint_off UNUSEDSIGNAL
  // Room is read from the ready of each bank
  wire [BANK_CNT_W-1:0] bank_count[0:1];
  // verilator lint_on UNUSEDSIGNAL

  assign bank_s_valid[0] = wr_bank_reg ? s_second : s_first;
  assign bank_s_valid[1] = wr_bank_reg ? s_first : s_second;
  assign bank_s_data[0] = wr_bank_reg ? s_second_data : s_first_data;
  assign bank_s_data[1] = wr_bank_reg ? s_first_data : s_second_data;

  assign s_room_one = bank_s_ready[wr_bank_reg];
  assign s_room_two = &bank_s_ready;

  assign m_valid = bank_m_valid[rd_bank_reg];
  assign m_data = bank_m_data[rd_bank_reg];
  assign bank_m_ready[0] = m_ready & ~rd_bank_reg;
  assign bank_m_ready[1] = m_ready & rd_bank_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      rtm_fifo #(
          .DATA_W(DATA_W),
          .DEPTH (BANK_DEPTH)
      ) u_fifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear  (clear),
          .s_valid(bank_s_valid[bank]),
          .s_ready(bank_s_ready[bank]),
          .s_data (bank_s_data[bank]),
          .m_valid(bank_m_valid[bank]),
          .m_ready(bank_m_ready[bank]),
          .m_data (bank_m_data[bank]),
          .count  (bank_count[bank])
      );
    end
  endgenerate

  // Step the bank pointers
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_bank_reg <= 1'b0;
      rd_bank_reg <= 1'b0;
    end else begin
      if (s_first && !s_second) begin
        wr_bank_reg <= ~wr_bank_reg;
      end
      if (m_valid && m_ready) begin
        rd_bank_reg <= ~rd_bank_reg;
      end
    end
  end

endmodule
