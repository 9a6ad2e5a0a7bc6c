// Scratchpad checker

module rtm_spad_sva #(
    parameter integer SPAD_KIB = 512,
    parameter integer BANKS    = 4,
    parameter integer READS    = 6,
    parameter integer WRITES   = 4,
    parameter integer ADDR_W   = 14,
    parameter integer DATA_W   = 256
) (
    input wire clk,
    input wire rst_n,

    input wire [        READS-1:0] s_rd_valid,
    input wire [        READS-1:0] s_rd_ready,
    input wire [ READS*ADDR_W-1:0] s_rd_addr,
    input wire [        READS-1:0] m_rd_resp,
    input wire [       WRITES-1:0] s_wr_valid,
    input wire [       WRITES-1:0] s_wr_ready,
    input wire [WRITES*ADDR_W-1:0] s_wr_addr,
    input wire [WRITES*DATA_W-1:0] s_wr_data,

    input wire [BANKS*(READS+WRITES)-1:0] bank_grant
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REQS = READS + WRITES;
  localparam integer LAT = RTM_SPAD_RD_LAT;
  localparam integer BEATS = SPAD_KIB * 1024 / RTM_BEAT_BYTES;
  localparam integer FAIR_BOUND = REQS;
  localparam integer WAIT_W = 8;

  wire [REQS-1:0] valid = {s_wr_valid, s_rd_valid};
  wire [REQS-1:0] ready = {s_wr_ready, s_rd_ready};
  wire [READS-1:0] fire = s_rd_valid & s_rd_ready;

  // Reset level at the previous edge. Both start cleared, so the first edge
  // after time zero is never taken as a second cycle of reset or of operation.
  reg running_reg;
  reg resetting_reg;

  initial begin
    running_reg   = 1'b0;
    resetting_reg = 1'b0;
  end

  always @(posedge clk) begin
    running_reg   <= rst_n;
    resetting_reg <= !rst_n;
  end

  // Track read handshakes to their response slot, dropped by reset
  reg [READS-1:0] flight_reg[0:LAT-1];
  reg [WAIT_W-1:0] wait_reg[0:REQS-1];
  integer stage;
  integer req;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < LAT; stage = stage + 1) begin
        flight_reg[stage] <= {READS{1'b0}};
      end
    end else begin
      flight_reg[0] <= fire;
      for (stage = 1; stage < LAT; stage = stage + 1) begin
        flight_reg[stage] <= flight_reg[stage-1];
      end
    end
  end

  // Keep each refused request for the stability check. Registers stand in for
  // $stable because Verilator mixes up its sampled values across generate loops.
  reg [         REQS-1:0] refused_reg;
  reg [  REQS*ADDR_W-1:0] addr_reg;
  reg [WRITES*DATA_W-1:0] data_reg;

  always @(posedge clk) begin
    refused_reg <= {REQS{rst_n}} & valid & ~ready;
    addr_reg    <= {s_wr_addr, s_rd_addr};
    data_reg    <= s_wr_data;
  end

  // Count the cycles each requester has waited with valid held
  always @(posedge clk) begin
    for (req = 0; req < REQS; req = req + 1) begin
      if (!rst_n || !valid[req] || ready[req]) begin
        wait_reg[req] <= {WAIT_W{1'b0}};
      end else if (wait_reg[req] != {WAIT_W{1'b1}}) begin
        wait_reg[req] <= wait_reg[req] + 1'b1;
      end
    end
  end

  // Accept only the sizes the build supports
  initial begin
    a_size :
    assert (SPAD_KIB >= 32 && SPAD_KIB <= RTM_SPAD_MAX_KIB && (SPAD_KIB & (SPAD_KIB - 1)) == 0)
    else $error("SPAD_KIB %0d is not a power of two from 32 to %0d", SPAD_KIB, RTM_SPAD_MAX_KIB);
  end

  // Quiet ports in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> ready == {REQS{1'b0}});

  a_no_resp_in_reset :
  assert property (@(posedge clk) !rst_n && resetting_reg |-> m_rd_resp == {READS{1'b0}});

  // Answer exactly the handshakes LAT cycles back, none from before a reset
  a_resp_slot :
  assert property (@(posedge clk) rst_n && running_reg |-> m_rd_resp == flight_reg[LAT-1]);

  genvar r;
  genvar b;
  generate
    for (r = 0; r < READS; r = r + 1) begin : g_rd
      wire [ADDR_W-1:0] addr = s_rd_addr[r*ADDR_W+:ADDR_W];

      a_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          refused_reg[r] |-> s_rd_valid[r] && addr == addr_reg[r*ADDR_W+:ADDR_W]);

      a_in_range :
      assert property (@(posedge clk) disable iff (!rst_n) s_rd_valid[r] |-> {18'd0, addr} < BEATS);

      a_latency :
      assert property (@(posedge clk) disable iff (!rst_n) fire[r] |-> ##LAT m_rd_resp[r]);

    end

    for (r = 0; r < WRITES; r = r + 1) begin : g_wr
      wire [ADDR_W-1:0] addr = s_wr_addr[r*ADDR_W+:ADDR_W];
      wire [DATA_W-1:0] data = s_wr_data[r*DATA_W+:DATA_W];

      a_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          refused_reg[READS+r] |-> s_wr_valid[r] &&
          addr == addr_reg[(READS+r)*ADDR_W+:ADDR_W] && data == data_reg[r*DATA_W+:DATA_W]);

      a_in_range :
      assert property (@(posedge clk) disable iff (!rst_n) s_wr_valid[r] |-> {18'd0, addr} < BEATS);
    end

    for (r = 0; r < REQS; r = r + 1) begin : g_req
      a_ready_asked :
      assert property (@(posedge clk) ready[r] |-> valid[r]);

      // Grant a waiting requester within FAIR_BOUND cycles
      a_fair :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid[r] && !ready[r] |-> {{(32 - WAIT_W) {1'b0}}, wait_reg[r]} < FAIR_BOUND - 1);
    end

    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      a_one_grant :
      assert property (@(posedge clk) $onehot0(bank_grant[b*REQS+:REQS]));
    end
  endgenerate

endmodule

bind rtm_spad rtm_spad_sva #(
    .SPAD_KIB(SPAD_KIB),
    .BANKS   (BANKS),
    .READS   (READS),
    .WRITES  (WRITES),
    .ADDR_W  (ADDR_W),
    .DATA_W  (DATA_W)
) u_spad_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_rd_valid(s_rd_valid),
    .s_rd_ready(s_rd_ready),
    .s_rd_addr (s_rd_addr),
    .m_rd_resp (m_rd_resp),
    .s_wr_valid(s_wr_valid),
    .s_wr_ready(s_wr_ready),
    .s_wr_addr (s_wr_addr),
    .s_wr_data (s_wr_data),
    .bank_grant(bank_grant)
);
