// Scratchpad read return proof harness

module rtm_spad_fv #(
    parameter integer SPAD_KIB = 32
) (
    input wire             clk,
    input wire             rst_n,
    input wire [      5:0] s_rd_valid,
    input wire [ 6*14-1:0] s_rd_addr,
    input wire [      4:0] s_wr_valid,
    input wire [ 5*14-1:0] s_wr_addr,
    input wire [5*256-1:0] s_wr_data
);

  `include "rtm_defs.vh"

  localparam integer READS = RTM_NUM_RD;
  localparam integer BANK_LAT = 3;
  localparam integer MAX_OUT = RTM_SPAD_RD_OUT;
  localparam integer OUT_W = 4;

  wire [      5:0] s_rd_ready;
  wire [      4:0] s_wr_ready;
  wire [      5:0] m_rd_resp;
  wire [6*256-1:0] m_rd_data;

  rtm_spad #(
      .SPAD_KIB(SPAD_KIB)
  ) u_spad (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_rd_valid(s_rd_valid),
      .s_rd_ready(s_rd_ready),
      .s_rd_addr (s_rd_addr),
      .m_rd_resp (m_rd_resp),
      .m_rd_data (m_rd_data),
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(s_wr_ready),
      .s_wr_addr (s_wr_addr),
      .s_wr_data (s_wr_data)
  );

  // Start in reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Shift every read grant along to its response slot, a reset drops them
  wire [READS-1:0] grant = u_spad.grant[READS-1:0];
  reg [READS-1:0] flight_reg[0:BANK_LAT-1];
  reg running_reg;
  integer stage;

  always @(posedge clk) begin
    running_reg <= rst_n;
    if (!rst_n) begin
      for (stage = 0; stage < BANK_LAT; stage = stage + 1) begin
        flight_reg[stage] <= {READS{1'b0}};
      end
    end else begin
      flight_reg[0] <= grant;
      for (stage = 1; stage < BANK_LAT; stage = stage + 1) begin
        flight_reg[stage] <= flight_reg[stage-1];
      end
    end
  end

  // Count the reads of each channel from handshake to response
  wire [READS-1:0] fire = s_rd_valid & s_rd_ready;
  reg [OUT_W-1:0] out_reg[0:READS-1];
  integer port;

  always @(posedge clk) begin
    for (port = 0; port < READS; port = port + 1) begin
      if (!rst_n) begin
        out_reg[port] <= {OUT_W{1'b0}};
      end else begin
        out_reg[port] <= out_reg[port] + {{(OUT_W - 1) {1'b0}}, fire[port]} -
            {{(OUT_W - 1) {1'b0}}, m_rd_resp[port]};
      end
    end
  end

  // Check each channel gets a response exactly BANK_LAT cycles after each
  // grant of its reads and at no other time, and only for a read it asked
  always @(*) begin
    if (past_valid_reg && rst_n && running_reg) begin
      a_resp_slot : assert (m_rd_resp == flight_reg[BANK_LAT-1]);
    end
  end

  genvar c;
  generate
    for (c = 0; c < READS; c = c + 1) begin : g_port
      always @(*) begin
        if (past_valid_reg && rst_n) begin
          assert (!m_rd_resp[c] || out_reg[c] != {OUT_W{1'b0}});
          assert ({{(32 - OUT_W) {1'b0}}, out_reg[c]} <= MAX_OUT);
        end
      end
    end
  endgenerate

  // Show two channels answered in one cycle from different banks
  always @(*) begin
    if (past_valid_reg && rst_n && running_reg) begin
      c_two : cover (m_rd_resp[0] && m_rd_resp[5]);
      c_wr4 : cover (u_spad.grant[RTM_NUM_CH-1] && u_spad.grant[0]);
    end
  end

endmodule
