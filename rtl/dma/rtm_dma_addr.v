// DMA burst address issue

module rtm_dma_addr #(
    parameter integer CHANNELS = 6,
    parameter [3:0]   ID_BASE  = 4'd0,
    parameter integer ADDR_W   = 32,
    parameter integer LEN_W    = 4
) (
    input wire clk,
    input wire rst_n,

    // Channel bursts
    input  wire                       allow,
    input  wire                       room,
    input  wire [       CHANNELS-1:0] req,
    input  wire [CHANNELS*ADDR_W-1:0] addr,
    input  wire [ CHANNELS*LEN_W-1:0] len,
    input  wire [                3:0] cache,
    input  wire [                2:0] prot,
    input  wire                       id_context,
    output wire [       CHANNELS-1:0] take,
    output wire                       push,

    // AXI4 address channel
    output wire [       4:0] m_id,
    output wire [ADDR_W-1:0] m_addr,
    output wire [       7:0] m_len,
    output wire [       2:0] m_size,
    output wire [       1:0] m_burst,
    output wire              m_lock,
    output wire [       3:0] m_cache,
    output wire [       2:0] m_prot,
    output wire [       3:0] m_qos,
    output wire              m_valid,
    input  wire              m_ready
);

  localparam integer CH_W = 4;
  localparam integer ID_W = CH_W + 1;
  localparam integer CACHE_W = 4;
  localparam integer PROT_W = 3;
  localparam integer AX_W = ID_W + ADDR_W + LEN_W + CACHE_W + PROT_W;
  localparam [2:0] AXI_SIZE_32 = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;

  integer                k;

  wire    [CHANNELS-1:0] grant;
  wire                   skid_ready;
  wire                   space = skid_ready & room;
  reg     [    AX_W-1:0] payload;

  assign take = grant & {CHANNELS{space}};
  assign push = (grant != {CHANNELS{1'b0}}) && space;

  // Arbitrate among the channels
  rtm_dma_rr_arb #(
      .N(CHANNELS)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req & {CHANNELS{allow}}),
      .take (space),
      .grant(grant)
  );

  always @(*) begin
    payload = {AX_W{1'b0}};
    for (k = 0; k < CHANNELS; k = k + 1) begin
      if (grant[k]) begin
        payload = {
          id_context,
          ID_BASE + k[CH_W-1:0],
          addr[k*ADDR_W+:ADDR_W],
          len[k*LEN_W+:LEN_W],
          cache,
          prot
        };
      end
    end
  end

  // Register the address channel
  rtm_dma_skid #(
      .DATA_W(AX_W)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(skid_ready),
      .s_data (payload),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data ({m_id, m_addr, m_len[LEN_W-1:0], m_cache, m_prot})
  );

  assign m_len[7:LEN_W] = {(8 - LEN_W) {1'b0}};
  assign m_size         = AXI_SIZE_32;
  assign m_burst        = AXI_BURST_INCR;
  assign m_lock         = 1'b0;
  assign m_qos          = 4'd0;

endmodule
