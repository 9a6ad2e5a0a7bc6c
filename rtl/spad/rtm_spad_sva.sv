// Scratchpad checker

module rtm_spad_sva #(
    parameter integer SPAD_KIB = 512,
    parameter integer BANKS    = 4,
    parameter integer BANK_W   = 2,
    parameter integer READS    = 6,
    parameter integer WRITES   = 5,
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

    input wire [       2*(READS+WRITES)-1:0] slot_valid,
    input wire [       2*(READS+WRITES)-1:0] slot_load,
    input wire [2*(READS+WRITES)*BANK_W-1:0] slot_bank,
    input wire [           READS+WRITES-1:0] head_slot,
    input wire [           READS+WRITES-1:0] grant,
    input wire [   BANKS*(READS+WRITES)-1:0] bank_grant
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REQS = READS + WRITES;
  localparam integer SLOTS = 2 * REQS;
  localparam integer BANK_LAT = 3;
  localparam integer MAX_LAT = RTM_SPAD_RD_MAX_LAT;
  localparam integer MAX_OUT = RTM_SPAD_RD_OUT;
  localparam integer BEATS = SPAD_KIB * 1024 / RTM_BEAT_BYTES;
  localparam integer FAIR_BOUND = 2 * REQS - 1;
  localparam integer WAIT_W = 8;
  localparam integer OUT_W = 4;

  wire [REQS-1:0] valid = {s_wr_valid, s_rd_valid};
  wire [REQS-1:0] ready = {s_wr_ready, s_rd_ready};
  wire [READS-1:0] fire = s_rd_valid & s_rd_ready;

  // Reset level at the previous edge. Both start cleared, so the first edge
  // after time zero is never taken as following a reset edge or a cycle of operation.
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

  // Follow each read grant to its response slot, dropped by reset
  reg [READS-1:0] flight_reg[0:BANK_LAT-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < BANK_LAT; stage = stage + 1) begin
        flight_reg[stage] <= {READS{1'b0}};
      end
    end else begin
      flight_reg[0] <= grant[READS-1:0];
      for (stage = 1; stage < BANK_LAT; stage = stage + 1) begin
        flight_reg[stage] <= flight_reg[stage-1];
      end
    end
  end

  // Count reads in flight and the cycles since the last response
  reg [OUT_W-1:0] out_reg[0:READS-1];
  reg [WAIT_W-1:0] quiet_reg[0:READS-1];
  integer port;

  always @(posedge clk) begin
    for (port = 0; port < READS; port = port + 1) begin
      if (!rst_n) begin
        out_reg[port]   <= {OUT_W{1'b0}};
        quiet_reg[port] <= {WAIT_W{1'b0}};
      end else begin
        out_reg[port] <= out_reg[port] + {{(OUT_W - 1) {1'b0}}, fire[port]} -
            {{(OUT_W - 1) {1'b0}}, m_rd_resp[port]};
        if (m_rd_resp[port] || out_reg[port] == {OUT_W{1'b0}}) begin
          quiet_reg[port] <= {WAIT_W{1'b0}};
        end else if (quiet_reg[port] != {WAIT_W{1'b1}}) begin
          quiet_reg[port] <= quiet_reg[port] + 1'b1;
        end
      end
    end
  end

  // Stamp each request with its handshake cycle and count the cycles it waits for its bank
  reg [31:0] cycle_reg;
  reg [31:0] stamp_reg[0:SLOTS-1];
  reg [WAIT_W-1:0] age_reg[0:SLOTS-1];
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= 32'd0;
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot_load[slot]) begin
        stamp_reg[slot] <= cycle_reg;
        age_reg[slot]   <= {WAIT_W{1'b0}};
      end else if (slot_valid[slot] && age_reg[slot] != {WAIT_W{1'b1}}) begin
        age_reg[slot] <= age_reg[slot] + 1'b1;
      end
    end
  end

  // Keep each refused request for the stability check. Registers stand in for
  // $stable because Verilator mixes up its sampled values across generate loops.
  reg     [         REQS-1:0] refused_reg;
  reg     [  REQS*ADDR_W-1:0] addr_reg;
  reg     [WRITES*DATA_W-1:0] data_reg;
  reg     [       WAIT_W-1:0] wait_reg    [0:REQS-1];
  integer                     req;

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

  // Find the request each bank must serve: the oldest one waiting, by handshake cycle and then
  // channel, if it heads its channel
  reg [REQS-1:0] due;
  integer channel;
  integer other;
  integer head;

  always @(*) begin
    for (channel = 0; channel < REQS; channel = channel + 1) begin
      head = 2 * channel + {31'd0, head_slot[channel]};
      due[channel] = rst_n && slot_valid[head];
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (other / 2 != channel && slot_valid[other] &&
            slot_bank[other*BANK_W+:BANK_W] == slot_bank[head*BANK_W+:BANK_W] &&
            (stamp_reg[other] < stamp_reg[head] ||
             (stamp_reg[other] == stamp_reg[head] && other / 2 < channel))) begin
          due[channel] = 1'b0;
        end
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

  // Check the responses after every reset edge whatever rst_n is now, so that a reset of one
  // clock is checked as well.
  a_no_resp_in_reset :
  assert property (@(posedge clk) resetting_reg |-> m_rd_resp == {READS{1'b0}});

  // Answer exactly the grants BANK_LAT cycles back, none from before a reset
  a_resp_slot :
  assert property (@(posedge clk) rst_n && running_reg |-> m_rd_resp == flight_reg[BANK_LAT-1]);

  // Serve the oldest request of every bank, and only that one
  a_grant_oldest :
  assert property (@(posedge clk) grant == due);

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

      a_resp_asked :
      assert property (@(posedge clk) disable iff (!rst_n) m_rd_resp[r] |-> out_reg[r] != 0);

      a_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n) {28'd0, out_reg[r]} <= MAX_OUT);

      a_latency :
      assert property (@(posedge clk) disable iff (!rst_n) {24'd0, quiet_reg[r]} < MAX_LAT);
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
      // Accept while a slot of the channel is free
      a_ready_room :
      assert property (@(posedge clk) ready[r] == (rst_n && !(&slot_valid[2*r+:2])));

      // Accept a waiting requester within FAIR_BOUND cycles
      a_fair :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid[r] && !ready[r] |-> {{(32 - WAIT_W) {1'b0}}, wait_reg[r]} < FAIR_BOUND - 1);
    end

    for (r = 0; r < SLOTS; r = r + 1) begin : g_slot
      // Grant every accepted request within FAIR_BOUND cycles
      a_served :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_valid[r] |-> {{(32 - WAIT_W) {1'b0}}, age_reg[r]} < FAIR_BOUND);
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
    .BANK_W  (BANK_W),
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
    .slot_valid(slot_valid),
    .slot_load (slot_load),
    .slot_bank (slot_bank),
    .head_slot (head_slot),
    .grant     (grant),
    .bank_grant(bank_grant)
);
