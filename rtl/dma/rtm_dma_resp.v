// DMA response matching and error record

module rtm_dma_resp #(
    parameter integer NUM_RD     = 6,
    parameter integer NUM_WR     = 5,
    parameter integer MAX_RD_OUT = 16,
    parameter integer MAX_WR_OUT = 16,
    parameter integer ADDR_W     = 32,
    parameter integer DATA_W     = 256,
    parameter integer RD_OUT_W   = $clog2(MAX_RD_OUT + 1),
    parameter integer WR_OUT_W   = $clog2(MAX_WR_OUT + 1)
) (
    input wire clk,
    input wire rst_n,

    // Control and status
    // Port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input  wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire        clear,
    input  wire        count_clear,
    input  wire        id_context,
    output wire        halt,
    output wire        err_valid,
    output wire [ 3:0] err_channel,
    output wire [31:0] err_addr,
    output wire [ 1:0] err_resp,
    output wire [ 1:0] stray_pulse,
    output wire [31:0] rd_bytes,

    // Outstanding bursts
    input  wire                ar_push,
    input  wire                aw_push,
    output wire [RD_OUT_W-1:0] rd_out,
    output wire [WR_OUT_W-1:0] wr_out,

    // Channel returns
    input  wire [NUM_RD*ADDR_W-1:0] rd_ret_addr,
    input  wire [NUM_WR*ADDR_W-1:0] wr_ret_addr,
    output wire [       NUM_RD-1:0] rd_push,
    output wire [       DATA_W-1:0] r_data,
    output wire [       NUM_RD-1:0] rd_ret_take,
    output wire [       NUM_WR-1:0] wr_ret_take,

    // AXI4 handshakes and responses
    input  wire [       3:0] aw_channel,
    input  wire              m_axi_awvalid,
    input  wire              m_axi_awready,
    input  wire [       4:0] m_axi_bid,
    input  wire [       1:0] m_axi_bresp,
    input  wire              m_axi_bvalid,
    output wire              m_axi_bready,
    input  wire [       3:0] ar_channel,
    input  wire              m_axi_arvalid,
    input  wire              m_axi_arready,
    input  wire [       4:0] m_axi_rid,
    input  wire [DATA_W-1:0] m_axi_rdata,
    input  wire [       1:0] m_axi_rresp,
    input  wire              m_axi_rlast,
    input  wire              m_axi_rvalid,
    output wire              m_axi_rready
);

  // The shared header has more constants than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ID_W = RTM_AXI_ID_W;
  localparam integer CH_W = RTM_CH_W;
  localparam integer CTX_BIT = RTM_AXI_ID_CTX_BIT;
  localparam integer WR_IDX_W = 3;
  localparam integer AXI_RESP_ERR_BIT = 1;

  integer                k;

  // Status registers
  reg                    halt_reg;
  reg                    err_valid_reg;
  reg     [    CH_W-1:0] err_channel_reg;
  reg     [  ADDR_W-1:0] err_addr_reg;
  reg     [         1:0] err_resp_reg;
  reg     [         1:0] stray_reg;
  reg     [        31:0] rd_bytes_reg;
  reg                    rready_reg;
  reg                    bready_reg;

  // Outstanding bursts
  reg     [RD_OUT_W-1:0] rd_out_reg;
  reg     [RD_OUT_W-1:0] rd_cnt_reg                              [0:NUM_RD-1];
  reg     [WR_OUT_W-1:0] wr_out_reg;
  reg     [WR_OUT_W-1:0] wr_cnt_reg                              [0:NUM_WR-1];
  reg                    ar_fire_reg;
  reg     [    CH_W-1:0] ar_channel_reg;
  reg                    aw_fire_reg;
  reg     [    CH_W-1:0] aw_channel_reg;

  // Registered R and B inputs
  reg                    r_valid_reg;
  reg     [    ID_W-1:0] r_id_reg;
  reg     [  DATA_W-1:0] r_data_reg;
  reg     [         1:0] r_resp_reg;
  reg                    r_last_reg;
  reg                    b_valid_reg;
  reg     [    ID_W-1:0] b_id_reg;
  reg     [         1:0] b_resp_reg;

  wire                   ar_fire = m_axi_arvalid & m_axi_arready;
  wire                   aw_fire = m_axi_awvalid & m_axi_awready;
  wire    [  NUM_RD-1:0] rd_ar_fire;
  wire    [  NUM_RD-1:0] rd_ar_last;
  wire    [  NUM_RD-1:0] rd_has_out;
  wire    [  NUM_WR-1:0] wr_aw_fire;
  wire    [  NUM_WR-1:0] wr_aw_last;
  wire    [  NUM_WR-1:0] wr_has_out;

  // Count a burst as outstanding from the cycle after its AR or AW handshake. The R and B
  // inputs are registered, so the handshake of the capture cycle is taken off again, and a
  // response in the same cycle as the only handshake of its ID is treated as stray.
  genvar c;
  generate
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_rd
      assign rd_ar_fire[c] = ar_fire && (ar_channel == c);
      assign rd_ar_last[c] = ar_fire_reg && (ar_channel_reg == c);
      assign rd_has_out[c] = (rd_cnt_reg[c] > {{(RD_OUT_W - 1) {1'b0}}, rd_ar_last[c]});
    end

    for (c = 0; c < NUM_WR; c = c + 1) begin : g_wr
      assign wr_aw_fire[c] = aw_fire && (aw_channel == RTM_CH_WR0 + c);
      assign wr_aw_last[c] = aw_fire_reg && (aw_channel_reg == RTM_CH_WR0 + c);
      assign wr_has_out[c] = (wr_cnt_reg[c] > {{(WR_OUT_W - 1) {1'b0}}, wr_aw_last[c]});
    end
  endgenerate

  // Register R and B, both always accepted
  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg  <= 1'b0;
      bready_reg  <= 1'b0;
      r_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      rready_reg  <= 1'b1;
      bready_reg  <= 1'b1;
      r_valid_reg <= m_axi_rvalid & rready_reg;
      b_valid_reg <= m_axi_bvalid & bready_reg;
    end
  end

  always @(posedge clk) begin
    r_id_reg   <= m_axi_rid;
    r_data_reg <= m_axi_rdata;
    r_resp_reg <= m_axi_rresp;
    r_last_reg <= m_axi_rlast;
    b_id_reg   <= m_axi_bid;
    b_resp_reg <= m_axi_bresp;
  end

  assign m_axi_rready = rready_reg;
  assign m_axi_bready = bready_reg;

  // Match responses to outstanding bursts of the running context, anything else is stray
  wire [    CH_W-1:0] r_channel = r_id_reg[CH_W-1:0];
  wire [         2:0] r_idx = r_channel[2:0];
  wire                r_is_rd = (r_channel < NUM_RD[CH_W-1:0]);
  wire                r_here = (r_id_reg[CTX_BIT] == id_context);
  wire [         7:0] rd_has_out_pad = {{(8 - NUM_RD) {1'b0}}, rd_has_out};
  wire                r_ok = r_valid_reg && r_is_rd && r_here && rd_has_out_pad[r_idx];
  wire                r_stray = r_valid_reg && !r_ok;
  wire                r_err = r_ok && r_resp_reg[AXI_RESP_ERR_BIT];
  wire                r_done = r_ok && r_last_reg;

  wire [    CH_W-1:0] b_channel = b_id_reg[CH_W-1:0];
  wire [WR_IDX_W-1:0] b_idx = b_channel[WR_IDX_W-1:0] - RTM_CH_WR0[WR_IDX_W-1:0];
  wire                b_is_wr = (b_channel >= RTM_CH_WR0) && (b_channel <= RTM_CH_WR4);
  wire                b_here = (b_id_reg[CTX_BIT] == id_context);
  wire [         7:0] wr_has_out_pad = {{(8 - NUM_WR) {1'b0}}, wr_has_out};
  wire                b_ok = b_valid_reg && b_is_wr && b_here && wr_has_out_pad[b_idx];
  wire                b_stray = b_valid_reg && !b_ok;
  wire                b_err = b_ok && b_resp_reg[AXI_RESP_ERR_BIT];

  generate
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_rd_route
      assign rd_push[c]     = r_ok && (r_idx == c) && !halt_reg && !r_resp_reg[AXI_RESP_ERR_BIT];
      assign rd_ret_take[c] = r_done && (r_idx == c);
    end
    for (c = 0; c < NUM_WR; c = c + 1) begin : g_wr_route
      assign wr_ret_take[c] = b_ok && (b_idx == c);
    end
  endgenerate

  // Count outstanding bursts, the totals from arbitration and per ID from the handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_fire_reg <= 1'b0;
      ar_channel_reg <= {CH_W{1'b0}};
      aw_fire_reg <= 1'b0;
      aw_channel_reg <= {CH_W{1'b0}};
      rd_out_reg <= {RD_OUT_W{1'b0}};
      wr_out_reg <= {WR_OUT_W{1'b0}};
      for (k = 0; k < NUM_RD; k = k + 1) begin
        rd_cnt_reg[k] <= {RD_OUT_W{1'b0}};
      end
      for (k = 0; k < NUM_WR; k = k + 1) begin
        wr_cnt_reg[k] <= {WR_OUT_W{1'b0}};
      end
    end else begin
      ar_fire_reg <= ar_fire;
      ar_channel_reg <= ar_channel;
      aw_fire_reg <= aw_fire;
      aw_channel_reg <= aw_channel;
      rd_out_reg <= rd_out_reg + {{(RD_OUT_W - 1) {1'b0}}, ar_push} -
          {{(RD_OUT_W - 1) {1'b0}}, r_done};
      wr_out_reg <= wr_out_reg + {{(WR_OUT_W - 1) {1'b0}}, aw_push} -
          {{(WR_OUT_W - 1) {1'b0}}, b_ok};
      for (k = 0; k < NUM_RD; k = k + 1) begin
        rd_cnt_reg[k] <= rd_cnt_reg[k] + {{(RD_OUT_W - 1) {1'b0}}, rd_ar_fire[k]} -
            {{(RD_OUT_W - 1) {1'b0}}, rd_ret_take[k]};
      end
      for (k = 0; k < NUM_WR; k = k + 1) begin
        wr_cnt_reg[k] <= wr_cnt_reg[k] +
            {{(WR_OUT_W - 1) {1'b0}}, wr_aw_fire[k]} -
            {{(WR_OUT_W - 1) {1'b0}}, wr_ret_take[k]};
      end
    end
  end

  // Record the first error and halt issue on error or abort
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      halt_reg      <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      if (abort || r_err || b_err) begin
        halt_reg <= 1'b1;
      end
      if (!err_valid_reg && (r_err || b_err)) begin
        err_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_channel_reg <= {CH_W{1'b0}};
      err_addr_reg    <= {ADDR_W{1'b0}};
      err_resp_reg    <= 2'd0;
    end else if (!err_valid_reg && r_err) begin
      err_channel_reg <= r_channel;
      err_addr_reg    <= rd_ret_addr[r_idx*ADDR_W+:ADDR_W];
      err_resp_reg    <= r_resp_reg;
    end else if (!err_valid_reg && b_err) begin
      err_channel_reg <= b_channel;
      err_addr_reg    <= wr_ret_addr[b_idx*ADDR_W+:ADDR_W];
      err_resp_reg    <= b_resp_reg;
    end
  end

  // Byte counter and stray flags, one per context bit of the ID
  always @(posedge clk) begin
    if (!rst_n) begin
      stray_reg <= 2'd0;
    end else begin
      stray_reg[0] <= (r_stray && !r_id_reg[CTX_BIT]) || (b_stray && !b_id_reg[CTX_BIT]);
      stray_reg[1] <= (r_stray && r_id_reg[CTX_BIT]) || (b_stray && b_id_reg[CTX_BIT]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || count_clear) begin
      rd_bytes_reg <= 32'd0;
    end else if (r_ok) begin
      rd_bytes_reg <= rd_bytes_reg + RTM_BEAT_BYTES;
    end
  end

  assign halt = halt_reg;
  assign rd_out = rd_out_reg;
  assign wr_out = wr_out_reg;
  assign r_data = r_data_reg;
  assign err_valid = err_valid_reg;
  assign err_channel = err_channel_reg;
  assign err_addr = err_addr_reg;
  assign err_resp = err_resp_reg;
  assign stray_pulse = stray_reg;
  assign rd_bytes = rd_bytes_reg;

endmodule
