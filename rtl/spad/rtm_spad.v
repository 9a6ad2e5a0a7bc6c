// Scratchpad

module rtm_spad #(
    parameter integer SPAD_KIB = 512
) (
    input  wire             clk,
    input  wire             rst_n,
    // read ports
    input  wire [      5:0] s_rd_valid,
    output wire [      5:0] s_rd_ready,
    input  wire [ 6*14-1:0] s_rd_addr,
    output wire [      5:0] m_rd_resp,
    output wire [6*256-1:0] m_rd_data,
    // write ports
    input  wire [      4:0] s_wr_valid,
    output wire [      4:0] s_wr_ready,
    input  wire [ 5*14-1:0] s_wr_addr,
    input  wire [5*256-1:0] s_wr_data
);

  // The shared header has more constants than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer READS = RTM_NUM_RD;
  localparam integer WRITES = RTM_NUM_WR;
  localparam integer REQS = RTM_NUM_CH;
  localparam integer ADDR_W = RTM_SPAD_ADDR_W;
  localparam integer DATA_W = RTM_AXI_DATA_W;
  localparam integer BANKS = 4;
  localparam integer BANK_W = 2;
  localparam integer BEATS = SPAD_KIB * 1024 / RTM_BEAT_BYTES;
  localparam integer DEPTH = BEATS / BANKS;
  localparam integer ROW_W = $clog2(DEPTH);

  wire [  REQS*ADDR_W-1:0] head_addr;
  wire [WRITES*DATA_W-1:0] head_data;
  wire [         REQS-1:0] head_slot;
  wire [       2*REQS-1:0] slot_valid;
  wire [       2*REQS-1:0] slot_load;
  wire [2*REQS*BANK_W-1:0] slot_bank;
  wire [         REQS-1:0] grant;
  wire [   BANKS*REQS-1:0] bank_grant;
  wire [  BANKS*READS-1:0] bank_reader;
  wire [ BANKS*DATA_W-1:0] bank_data;

  reg  [        READS-1:0] resp_reg;
  reg  [ READS*DATA_W-1:0] data_reg;
  reg  [        READS-1:0] resp_next;
  reg  [ READS*DATA_W-1:0] data_next;

  // Register every request in two slots of its channel. The ready of a channel then comes from
  // its slots, and the bank grants never reach back into the DMA in the same cycle.
  genvar r;
  generate
    for (r = 0; r < READS; r = r + 1) begin : g_rd_slots
      rtm_spad_slots #(
          .WIDTH (ADDR_W),
          .BANK_W(BANK_W)
      ) u_slots (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_valid     (s_rd_valid[r]),
          .s_ready     (s_rd_ready[r]),
          .s_payload   (s_rd_addr[r*ADDR_W+:ADDR_W]),
          .pop         (grant[r]),
          .head_payload(head_addr[r*ADDR_W+:ADDR_W]),
          .head_slot   (head_slot[r]),
          .slot_valid  (slot_valid[2*r+:2]),
          .slot_load   (slot_load[2*r+:2]),
          .slot_bank   (slot_bank[2*r*BANK_W+:2*BANK_W])
      );
    end

    for (r = 0; r < WRITES; r = r + 1) begin : g_wr_slots
      localparam integer CHANNEL = READS + r;

      rtm_spad_slots #(
          .WIDTH (DATA_W + ADDR_W),
          .BANK_W(BANK_W)
      ) u_slots (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_valid     (s_wr_valid[r]),
          .s_ready     (s_wr_ready[r]),
          .s_payload   ({s_wr_data[r*DATA_W+:DATA_W], s_wr_addr[r*ADDR_W+:ADDR_W]}),
          .pop         (grant[CHANNEL]),
          .head_payload({head_data[r*DATA_W+:DATA_W], head_addr[CHANNEL*ADDR_W+:ADDR_W]}),
          .head_slot   (head_slot[CHANNEL]),
          .slot_valid  (slot_valid[2*CHANNEL+:2]),
          .slot_load   (slot_load[2*CHANNEL+:2]),
          .slot_bank   (slot_bank[2*CHANNEL*BANK_W+:2*BANK_W])
      );
    end
  endgenerate

  // Grant each bank its oldest request
  rtm_spad_order #(
      .REQS  (REQS),
      .BANKS (BANKS),
      .BANK_W(BANK_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_valid(slot_valid),
      .slot_load (slot_load),
      .slot_bank (slot_bank),
      .head_slot (head_slot),
      .grant     (grant),
      .bank_grant(bank_grant)
  );

  // Interleave the banks on the low beat address bits
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      rtm_spad_bank #(
          .BANK_W(BANK_W),
          .DEPTH (DEPTH),
          .ROW_W (ROW_W),
          .ADDR_W(ADDR_W),
          .DATA_W(DATA_W),
          .READS (READS),
          .WRITES(WRITES)
      ) u_bank (
          .clk      (clk),
          .rst_n    (rst_n),
          .grant    (bank_grant[b*REQS+:REQS]),
          .req_addr (head_addr),
          .wr_data  (head_data),
          .rd_reader(bank_reader[b*READS+:READS]),
          .rd_data  (bank_data[b*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // Route each bank read to its channel
  integer c;
  integer i;
  always @(*) begin
    resp_next = {READS{1'b0}};
    data_next = {READS * DATA_W{1'b0}};
    for (c = 0; c < READS; c = c + 1) begin
      for (i = 0; i < BANKS; i = i + 1) begin
        resp_next[c] = resp_next[c] | bank_reader[i*READS+c];
        data_next[c*DATA_W+:DATA_W] = data_next[c*DATA_W+:DATA_W] |
            (bank_data[i*DATA_W+:DATA_W] & {DATA_W{bank_reader[i*READS+c]}});
      end
    end
  end

  // Register the responses
  always @(posedge clk) begin
    if (!rst_n) begin
      resp_reg <= {READS{1'b0}};
    end else begin
      resp_reg <= resp_next;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < READS; c = c + 1) begin
      if (resp_next[c]) begin
        data_reg[c*DATA_W+:DATA_W] <= data_next[c*DATA_W+:DATA_W];
      end
    end
  end

  assign m_rd_resp = resp_reg;
  assign m_rd_data = data_reg;

endmodule
