// AXI4 DMA engine, six read and four write channels

module rtm_dma #(
    parameter integer RD_FIFO_DEPTH = 64,
    parameter integer WR_FIFO_DEPTH = 64,
    parameter integer MAX_RD_OUT    = 16,
    parameter integer MAX_WR_OUT    = 16,
    parameter integer SPAD_EN       = 1
) (
    input wire clk,
    input wire rst_n,

    // Channel commands
    input  wire        cmd_valid,
    input  wire [ 3:0] cmd_channel,
    input  wire [31:0] cmd_base,
    input  wire [15:0] cmd_row_bytes,
    input  wire [11:0] cmd_rows,
    input  wire [31:0] cmd_stride,
    input  wire        cmd_target,
    output wire [ 9:0] ch_busy,

    // Control and status
    // Port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input  wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire        clear,
    input  wire        count_clear,
    output wire        drained,
    output wire        err_valid,
    output wire [ 3:0] err_channel,
    output wire [31:0] err_addr,
    output wire [ 1:0] err_resp,
    output wire        stray_pulse,
    output wire [31:0] rd_bytes,
    output wire [31:0] wr_bytes,
    // Bits 7 and 15 of the attribute register are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] cfg_attr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read streams
    output wire [   5:0] m_rd_valid,
    input  wire [   5:0] m_rd_ready,
    output wire [1535:0] m_rd_data,
    output wire [   5:0] m_rd_eol,
    output wire [   5:0] m_rd_eof,

    // Write streams
    input  wire [   3:0] s_wr_valid,
    output wire [   3:0] s_wr_ready,
    input  wire [1023:0] s_wr_data,
    // Write rows are counted from the command, the bound checker tests the flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   3:0] s_wr_eol,
    input  wire [   3:0] s_wr_eof,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scratchpad reads
    output wire [      5:0] m_spad_rd_valid,
    input  wire [      5:0] m_spad_rd_ready,
    output wire [ 6*14-1:0] m_spad_rd_addr,
    input  wire [      5:0] m_spad_rd_resp,
    input  wire [6*256-1:0] m_spad_rd_data,

    // Scratchpad writes
    output wire [      3:0] m_spad_wr_valid,
    input  wire [      3:0] m_spad_wr_ready,
    output wire [ 4*14-1:0] m_spad_wr_addr,
    output wire [4*256-1:0] m_spad_wr_data,

    // AXI4 write address
    output wire [ 3:0] m_axi_awid,
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire [ 3:0] m_axi_awqos,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,

    // AXI4 write data
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,

    // AXI4 write response
    input  wire [3:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,

    // AXI4 read address
    output wire [ 3:0] m_axi_arid,
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire [ 3:0] m_axi_arqos,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,

    // AXI4 read data
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready
);

  // The shared header has more constants than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = RTM_AXI_ADDR_W;
  localparam integer DATA_W = RTM_AXI_DATA_W;
  localparam integer STRB_W = RTM_AXI_STRB_W;
  localparam integer ID_W = RTM_AXI_ID_W;
  localparam integer NUM_RD = RTM_NUM_RD;
  localparam integer NUM_WR = RTM_NUM_WR;
  localparam integer LEN_W = 4;
  localparam integer DIM_W = RTM_DIM_W;
  localparam integer BEATS_W = RTM_ROWB_W - 4;
  localparam integer WR_IDX_W = 2;
  localparam integer RD_OUT_W = $clog2(MAX_RD_OUT + 1);
  localparam integer WR_OUT_W = $clog2(MAX_WR_OUT + 1);
  localparam integer CACHE_W = 4;
  localparam integer PROT_W = 3;
  localparam integer BYTES_W = 6;
  localparam integer AX_W = ID_W + ADDR_W + LEN_W + CACHE_W + PROT_W;
  localparam integer W_W = DATA_W + STRB_W + 1 + BYTES_W;
  localparam integer WQ_W = WR_IDX_W + LEN_W + 1;
  localparam [2:0] AXI_SIZE_32 = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam integer AXI_RESP_ERR_BIT = 1;
  localparam integer SPAD_ADDR_W = RTM_SPAD_ADDR_W;

  integer                      k;

  // Status registers
  reg                          halt_reg;
  reg                          err_valid_reg;
  reg     [          ID_W-1:0] err_channel_reg;
  reg     [        ADDR_W-1:0] err_addr_reg;
  reg     [               1:0] err_resp_reg;
  reg                          stray_reg;
  reg     [              31:0] rd_bytes_reg;
  reg     [              31:0] wr_bytes_reg;
  reg                          rready_reg;
  reg                          bready_reg;

  // Outstanding bursts
  reg     [      RD_OUT_W-1:0] rd_out_reg;
  reg     [      RD_OUT_W-1:0] rd_cnt_reg                                            [0:NUM_RD-1];
  reg     [      WR_OUT_W-1:0] wr_out_reg;
  reg     [      WR_OUT_W-1:0] wr_cnt_reg                                            [0:NUM_WR-1];
  reg                          ar_fire_reg;
  reg     [          ID_W-1:0] ar_id_reg;
  reg                          aw_fire_reg;
  reg     [          ID_W-1:0] aw_id_reg;

  // Registered R and B inputs
  reg                          r_valid_reg;
  reg     [          ID_W-1:0] r_id_reg;
  reg     [        DATA_W-1:0] r_data_reg;
  reg     [               1:0] r_resp_reg;
  reg                          r_last_reg;
  reg                          b_valid_reg;
  reg     [          ID_W-1:0] b_id_reg;
  reg     [               1:0] b_resp_reg;

  // W sequencing
  reg     [         LEN_W-1:0] w_beat_reg;
  reg     [      WR_OUT_W-1:0] w_granted_reg;

  // Read channel wiring
  wire    [        NUM_RD-1:0] rd_start;
  wire    [        NUM_RD-1:0] rd_issue_req;
  wire    [        NUM_RD-1:0] rd_issue_take;
  wire    [        NUM_RD-1:0] rd_ret_take;
  wire    [        NUM_RD-1:0] rd_push;
  wire    [        NUM_RD-1:0] rd_busy;
  wire    [        NUM_RD-1:0] rd_has_out;
  wire    [        ADDR_W-1:0] rd_issue_addr                                         [0:NUM_RD-1];
  wire    [         LEN_W-1:0] rd_issue_len                                          [0:NUM_RD-1];
  wire    [        ADDR_W-1:0] rd_ret_addr                                           [0:NUM_RD-1];
  wire    [        NUM_RD-1:0] rd_ar_fire;
  wire    [        NUM_RD-1:0] rd_ar_last;

  // Write channel wiring
  wire    [        NUM_WR-1:0] wr_start;
  wire    [        NUM_WR-1:0] wr_issue_req;
  wire    [        NUM_WR-1:0] wr_issue_take;
  wire    [        NUM_WR-1:0] wr_issue_row_end;
  wire    [        NUM_WR-1:0] wr_ret_take;
  wire    [        NUM_WR-1:0] wr_w_valid;
  wire    [        NUM_WR-1:0] wr_w_pop;
  wire    [        NUM_WR-1:0] wr_busy;
  wire    [        NUM_WR-1:0] wr_has_out;
  wire    [        ADDR_W-1:0] wr_issue_addr                                         [0:NUM_WR-1];
  wire    [         LEN_W-1:0] wr_issue_len                                          [0:NUM_WR-1];
  wire    [        ADDR_W-1:0] wr_ret_addr                                           [0:NUM_WR-1];
  wire    [        NUM_WR-1:0] wr_aw_fire;
  wire    [        NUM_WR-1:0] wr_aw_last;
  wire    [        DATA_W-1:0] wr_w_data                                             [0:NUM_WR-1];
  wire    [        STRB_W-1:0] wr_tail_strb                                          [0:NUM_WR-1];
  wire    [       BYTES_W-1:0] wr_tail_bytes                                         [0:NUM_WR-1];

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        NUM_RD-1:0] rd_ret_valid;
  wire    [        NUM_RD-1:0] rd_push_ready;
  wire    [NUM_RD*BEATS_W-1:0] rd_row_beats;
  wire    [  NUM_RD*DIM_W-1:0] rd_rows;
  wire    [        NUM_WR-1:0] wr_ret_valid;
  wire    [        NUM_WR-1:0] wr_push;
  wire    [        NUM_WR-1:0] wr_push_ready;
  wire    [NUM_WR*BEATS_W-1:0] wr_row_beats;
  wire    [  NUM_WR*DIM_W-1:0] wr_rows;
  wire    [      WR_OUT_W-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Scratchpad wiring
  wire    [        NUM_RD-1:0] rd_spad_pending;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        NUM_RD-1:0] rd_spad_push;
  wire    [        NUM_RD-1:0] rd_spad_mode;
  wire    [        NUM_WR-1:0] wr_spad_mode;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode commands. Without the scratchpad a command with target 1 is dropped and flagged by
  // the checker.
  wire                         cmd_take = cmd_valid & (~cmd_target | (SPAD_EN != 0));
  wire                         ar_fire = m_axi_arvalid & m_axi_arready;
  wire                         aw_fire = m_axi_awvalid & m_axi_awready;

  // Count a burst as outstanding from the cycle after its AR or AW handshake. The R and B
  // inputs are registered, so the handshake of the capture cycle is taken off again, and a
  // response in the same cycle as the only handshake of its ID is treated as stray.
  genvar c;
  generate
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_rd
      assign rd_start[c]   = cmd_take && (cmd_channel == c) && !rd_busy[c];
      assign rd_ar_fire[c] = ar_fire && (m_axi_arid == c);
      assign rd_ar_last[c] = ar_fire_reg && (ar_id_reg == c);
      assign rd_has_out[c] = (rd_cnt_reg[c] > {{(RD_OUT_W - 1) {1'b0}}, rd_ar_last[c]});

      rtm_dma_rd_chan #(
          .FIFO_DEPTH(RD_FIFO_DEPTH),
          .SPAD_EN   (SPAD_EN)
      ) u_chan (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (clear),
          .halt        (halt_reg),
          .start       (rd_start[c]),
          .target      (cmd_target),
          .base        (cmd_base),
          .row_bytes   (cmd_row_bytes),
          .rows        (cmd_rows),
          .stride      (cmd_stride),
          .issue_req   (rd_issue_req[c]),
          .issue_addr  (rd_issue_addr[c]),
          .issue_len   (rd_issue_len[c]),
          .issue_take  (rd_issue_take[c]),
          .ret_take    (rd_ret_take[c]),
          .ret_valid   (rd_ret_valid[c]),
          .ret_addr    (rd_ret_addr[c]),
          .push        (rd_push[c]),
          .push_data   (r_data_reg),
          .push_ready  (rd_push_ready[c]),
          .spad_valid  (m_spad_rd_valid[c]),
          .spad_ready  (m_spad_rd_ready[c]),
          .spad_addr   (m_spad_rd_addr[c*SPAD_ADDR_W+:SPAD_ADDR_W]),
          .spad_resp   (m_spad_rd_resp[c]),
          .spad_data   (m_spad_rd_data[c*DATA_W+:DATA_W]),
          .spad_push   (rd_spad_push[c]),
          .spad_pending(rd_spad_pending[c]),
          .spad_mode   (rd_spad_mode[c]),
          .m_valid     (m_rd_valid[c]),
          .m_ready     (m_rd_ready[c]),
          .m_data      (m_rd_data[c*DATA_W+:DATA_W]),
          .m_eol       (m_rd_eol[c]),
          .m_eof       (m_rd_eof[c]),
          .busy        (rd_busy[c]),
          .row_beats   (rd_row_beats[c*BEATS_W+:BEATS_W]),
          .frame_rows  (rd_rows[c*DIM_W+:DIM_W])
      );
    end

    for (c = 0; c < NUM_WR; c = c + 1) begin : g_wr
      assign wr_start[c]   = cmd_take && (cmd_channel == RTM_CH_WR0 + c) && !wr_busy[c];
      assign wr_aw_fire[c] = aw_fire && (m_axi_awid == RTM_CH_WR0 + c);
      assign wr_aw_last[c] = aw_fire_reg && (aw_id_reg == RTM_CH_WR0 + c);
      assign wr_has_out[c] = (wr_cnt_reg[c] > {{(WR_OUT_W - 1) {1'b0}}, wr_aw_last[c]});

      rtm_dma_wr_chan #(
          .FIFO_DEPTH(WR_FIFO_DEPTH),
          .SPAD_EN   (SPAD_EN)
      ) u_chan (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .halt         (halt_reg),
          .start        (wr_start[c]),
          .target       (cmd_target),
          .base         (cmd_base),
          .row_bytes    (cmd_row_bytes),
          .rows         (cmd_rows),
          .stride       (cmd_stride),
          .issue_req    (wr_issue_req[c]),
          .issue_addr   (wr_issue_addr[c]),
          .issue_len    (wr_issue_len[c]),
          .issue_row_end(wr_issue_row_end[c]),
          .issue_take   (wr_issue_take[c]),
          .ret_take     (wr_ret_take[c]),
          .ret_valid    (wr_ret_valid[c]),
          .ret_addr     (wr_ret_addr[c]),
          .s_valid      (s_wr_valid[c]),
          .s_ready      (s_wr_ready[c]),
          .s_data       (s_wr_data[c*DATA_W+:DATA_W]),
          .w_valid      (wr_w_valid[c]),
          .w_data       (wr_w_data[c]),
          .w_pop        (wr_w_pop[c]),
          .tail_strb    (wr_tail_strb[c]),
          .tail_bytes   (wr_tail_bytes[c]),
          .spad_valid   (m_spad_wr_valid[c]),
          .spad_ready   (m_spad_wr_ready[c]),
          .spad_addr    (m_spad_wr_addr[c*SPAD_ADDR_W+:SPAD_ADDR_W]),
          .spad_mode    (wr_spad_mode[c]),
          .busy         (wr_busy[c]),
          .push         (wr_push[c]),
          .push_ready   (wr_push_ready[c]),
          .row_beats    (wr_row_beats[c*BEATS_W+:BEATS_W]),
          .frame_rows   (wr_rows[c*DIM_W+:DIM_W])
      );

      assign m_spad_wr_data[c*DATA_W+:DATA_W] = wr_w_data[c];
    end
  endgenerate

  assign ch_busy = {wr_busy, rd_busy};

  // Arbitrate AR among read channels
  wire ar_skid_ready;
  wire [NUM_RD-1:0] ar_req = rd_issue_req & {NUM_RD{~halt_reg && (rd_out_reg < MAX_RD_OUT[RD_OUT_W-1:0])}};
  wire [NUM_RD-1:0] ar_grant;
  wire ar_push = (ar_grant != {NUM_RD{1'b0}}) && ar_skid_ready;
  reg [AX_W-1:0] ar_payload;

  assign rd_issue_take = ar_grant & {NUM_RD{ar_skid_ready}};

  rtm_dma_rr_arb #(
      .N(NUM_RD)
  ) u_ar_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ar_req),
      .take (ar_skid_ready),
      .grant(ar_grant)
  );

  always @(*) begin
    ar_payload = {AX_W{1'b0}};
    for (k = 0; k < NUM_RD; k = k + 1) begin
      if (ar_grant[k]) begin
        ar_payload = {
          k[ID_W-1:0],
          rd_issue_addr[k],
          rd_issue_len[k],
          cfg_attr[RTM_ATTR_ARCACHE_LSB+:CACHE_W],
          cfg_attr[RTM_ATTR_ARPROT_LSB+:PROT_W]
        };
      end
    end
  end

  rtm_dma_skid #(
      .DATA_W(AX_W)
  ) u_ar_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ar_push),
      .s_ready(ar_skid_ready),
      .s_data (ar_payload),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data ({m_axi_arid, m_axi_araddr, m_axi_arlen[LEN_W-1:0], m_axi_arcache, m_axi_arprot})
  );

  assign m_axi_arlen[7:LEN_W] = {(8 - LEN_W) {1'b0}};
  assign m_axi_arsize         = AXI_SIZE_32;
  assign m_axi_arburst        = AXI_BURST_INCR;
  assign m_axi_arlock         = 1'b0;
  assign m_axi_arqos          = 4'd0;

  // Arbitrate AW among write channels
  wire aw_skid_ready;
  wire wq_ready;
  wire aw_room = aw_skid_ready & wq_ready;
  wire [  NUM_WR-1:0] aw_req = wr_issue_req & {NUM_WR{~halt_reg && (wr_out_reg < MAX_WR_OUT[WR_OUT_W-1:0])}};
  wire [NUM_WR-1:0] aw_grant;
  wire aw_push = (aw_grant != {NUM_WR{1'b0}}) && aw_room;
  reg [AX_W-1:0] aw_payload;
  reg [WQ_W-1:0] wq_entry;

  assign wr_issue_take = aw_grant & {NUM_WR{aw_room}};

  rtm_dma_rr_arb #(
      .N(NUM_WR)
  ) u_aw_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (aw_req),
      .take (aw_room),
      .grant(aw_grant)
  );

  always @(*) begin
    aw_payload = {AX_W{1'b0}};
    wq_entry   = {WQ_W{1'b0}};
    for (k = 0; k < NUM_WR; k = k + 1) begin
      if (aw_grant[k]) begin
        aw_payload = {
          RTM_CH_WR0 + k[ID_W-1:0],
          wr_issue_addr[k],
          wr_issue_len[k],
          cfg_attr[RTM_ATTR_AWCACHE_LSB+:CACHE_W],
          cfg_attr[RTM_ATTR_AWPROT_LSB+:PROT_W]
        };
        wq_entry = {k[WR_IDX_W-1:0], wr_issue_len[k], wr_issue_row_end[k]};
      end
    end
  end

  rtm_dma_skid #(
      .DATA_W(AX_W)
  ) u_aw_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_push),
      .s_ready(aw_skid_ready),
      .s_data (aw_payload),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data ({m_axi_awid, m_axi_awaddr, m_axi_awlen[LEN_W-1:0], m_axi_awcache, m_axi_awprot})
  );

  assign m_axi_awlen[7:LEN_W] = {(8 - LEN_W) {1'b0}};
  assign m_axi_awsize         = AXI_SIZE_32;
  assign m_axi_awburst        = AXI_BURST_INCR;
  assign m_axi_awlock         = 1'b0;
  assign m_axi_awqos          = 4'd0;

  // Queue issued AW bursts for the W sequencer
  wire wq_valid;
  wire [WQ_W-1:0] wq_head;
  wire [WR_IDX_W-1:0] wq_idx = wq_head[WQ_W-1-:WR_IDX_W];
  wire [LEN_W-1:0] wq_len = wq_head[1+:LEN_W];
  wire wq_row_end = wq_head[0];
  wire w_skid_ready;
  wire w_last = (w_beat_reg == wq_len);
  wire w_tail = w_last & wq_row_end;
  wire w_go = wq_valid && (w_granted_reg != {WR_OUT_W{1'b0}}) && wr_w_valid[wq_idx] && w_skid_ready;
  wire wq_pop = w_go & w_last;
  wire [BYTES_W-1:0] w_bytes;
  wire [BYTES_W-1:0] w_out_bytes;
  wire w_fire = m_axi_wvalid & m_axi_wready;

  rtm_fifo #(
      .DATA_W(WQ_W),
      .DEPTH (MAX_WR_OUT)
  ) u_wq (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(aw_push),
      .s_ready(wq_ready),
      .s_data (wq_entry),
      .m_valid(wq_valid),
      .m_ready(wq_pop),
      .m_data (wq_head),
      .count  (wq_count)
  );

  generate
    for (c = 0; c < NUM_WR; c = c + 1) begin : g_wpop
      assign wr_w_pop[c] = w_go && (wq_idx == c);
    end
  endgenerate

  // Send W only for bursts whose AW has been accepted
  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg    <= {LEN_W{1'b0}};
      w_granted_reg <= {WR_OUT_W{1'b0}};
    end else begin
      if (w_go) begin
        w_beat_reg <= w_last ? {LEN_W{1'b0}} : w_beat_reg + 1'b1;
      end
      w_granted_reg <= w_granted_reg + {{(WR_OUT_W - 1) {1'b0}}, aw_fire} -
          {{(WR_OUT_W - 1) {1'b0}}, wq_pop};
    end
  end

  assign w_bytes = w_tail ? wr_tail_bytes[wq_idx] : STRB_W[BYTES_W-1:0];

  rtm_dma_skid #(
      .DATA_W(W_W)
  ) u_w_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(w_go),
      .s_ready(w_skid_ready),
      .s_data({wr_w_data[wq_idx], w_tail ? wr_tail_strb[wq_idx] : {STRB_W{1'b1}}, w_last, w_bytes}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data({m_axi_wdata, m_axi_wstrb, m_axi_wlast, w_out_bytes})
  );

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

  // Match responses to outstanding bursts, anything else is stray
  wire [         2:0] r_idx = r_id_reg[2:0];
  wire                r_is_rd = (r_id_reg < NUM_RD[ID_W-1:0]);
  wire [         7:0] rd_has_out_pad = {{(8 - NUM_RD) {1'b0}}, rd_has_out};
  wire                r_ok = r_valid_reg && r_is_rd && rd_has_out_pad[r_idx];
  wire                r_stray = r_valid_reg && !r_ok;
  wire                r_err = r_ok && r_resp_reg[AXI_RESP_ERR_BIT];
  wire                r_done = r_ok && r_last_reg;

  wire [WR_IDX_W-1:0] b_idx = b_id_reg[WR_IDX_W-1:0] - RTM_CH_WR0[WR_IDX_W-1:0];
  wire                b_is_wr = (b_id_reg >= RTM_CH_WR0) && (b_id_reg <= RTM_CH_WR3);
  wire                b_ok = b_valid_reg && b_is_wr && wr_has_out[b_idx];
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
      ar_id_reg   <= {ID_W{1'b0}};
      aw_fire_reg <= 1'b0;
      aw_id_reg   <= {ID_W{1'b0}};
      rd_out_reg  <= {RD_OUT_W{1'b0}};
      wr_out_reg  <= {WR_OUT_W{1'b0}};
      for (k = 0; k < NUM_RD; k = k + 1) begin
        rd_cnt_reg[k] <= {RD_OUT_W{1'b0}};
      end
      for (k = 0; k < NUM_WR; k = k + 1) begin
        wr_cnt_reg[k] <= {WR_OUT_W{1'b0}};
      end
    end else begin
      ar_fire_reg <= ar_fire;
      ar_id_reg <= m_axi_arid;
      aw_fire_reg <= aw_fire;
      aw_id_reg <= m_axi_awid;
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
      err_channel_reg <= {ID_W{1'b0}};
      err_addr_reg    <= {ADDR_W{1'b0}};
      err_resp_reg    <= 2'd0;
    end else if (!err_valid_reg && r_err) begin
      err_channel_reg <= r_id_reg;
      err_addr_reg    <= rd_ret_addr[r_idx];
      err_resp_reg    <= r_resp_reg;
    end else if (!err_valid_reg && b_err) begin
      err_channel_reg <= b_id_reg;
      err_addr_reg    <= wr_ret_addr[b_idx];
      err_resp_reg    <= b_resp_reg;
    end
  end

  // Byte counters and stray flag
  always @(posedge clk) begin
    if (!rst_n) begin
      stray_reg <= 1'b0;
    end else begin
      stray_reg <= r_stray | b_stray;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || count_clear) begin
      rd_bytes_reg <= 32'd0;
      wr_bytes_reg <= 32'd0;
    end else begin
      if (r_ok) begin
        rd_bytes_reg <= rd_bytes_reg + RTM_BEAT_BYTES;
      end
      if (w_fire) begin
        wr_bytes_reg <= wr_bytes_reg + {{(32 - BYTES_W) {1'b0}}, w_out_bytes};
      end
    end
  end

  assign drained = (rd_out_reg == {RD_OUT_W{1'b0}}) && (wr_out_reg == {WR_OUT_W{1'b0}}) &&
      !wq_valid && (rd_spad_pending == {NUM_RD{1'b0}});
  assign err_valid = err_valid_reg;
  assign err_channel = err_channel_reg;
  assign err_addr = err_addr_reg;
  assign err_resp = err_resp_reg;
  assign stray_pulse = stray_reg;
  assign rd_bytes = rd_bytes_reg;
  assign wr_bytes = wr_bytes_reg;

endmodule
