// DMA outstanding-burst accounting proof harness

module rtm_dma_fv #(
    parameter integer RD_FIFO_DEPTH = 16,
    parameter integer WR_FIFO_DEPTH = 16,
    parameter integer MAX_RD_OUT    = 2,
    parameter integer MAX_WR_OUT    = 2,
    parameter integer MAX_ROW_BYTES = 128,
    parameter integer MAX_ROWS      = 2
) (
    input wire clk,
    input wire rst_n,

    // Sequencer side
    input wire        cmd_valid,
    input wire [ 3:0] cmd_channel,
    input wire [31:0] cmd_base,
    input wire [15:0] cmd_row_bytes,
    input wire [11:0] cmd_rows,
    input wire [31:0] cmd_stride,
    input wire        abort_in,
    input wire        clear,
    input wire        count_clear,
    input wire [15:0] cfg_attr,
    input wire [ 5:0] m_rd_ready,
    input wire [ 3:0] s_wr_valid,
    input wire [ 3:0] s_wr_eol,
    input wire [ 3:0] s_wr_eof,

    // Memory side
    input wire       m_axi_awready,
    input wire       m_axi_wready,
    input wire [3:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire       m_axi_bvalid,
    input wire       m_axi_arready,
    input wire [3:0] m_axi_rid,
    input wire [1:0] m_axi_rresp,
    input wire       m_axi_rlast,
    input wire       m_axi_rvalid
);

  localparam integer IDS = 16;
  localparam integer QUEUE_W = 2;
  localparam integer QUEUE_D = 4;
  localparam integer OUT_W = 4;
  localparam integer BEAT_CNT_W = 8;
  localparam integer TOTAL_W = 8;

  // Start in reset
  reg past_valid_reg = 1'b0;
  reg past_rst_n_reg;
  always @(posedge clk) begin
    past_valid_reg <= 1'b1;
    past_rst_n_reg <= rst_n;
  end
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  wire [   9:0] ch_busy;
  wire          drained;
  wire          err_valid;
  wire [   3:0] err_channel;
  wire [  31:0] err_addr;
  wire [   1:0] err_resp;
  wire          stray_pulse;
  wire [  31:0] rd_bytes;
  wire [  31:0] wr_bytes;
  wire [   5:0] m_rd_valid;
  wire [1535:0] m_rd_data;
  wire [   5:0] m_rd_eol;
  wire [   5:0] m_rd_eof;
  wire [   3:0] s_wr_ready;
  wire [   3:0] m_axi_awid;
  wire [  31:0] m_axi_awaddr;
  wire [   7:0] m_axi_awlen;
  wire [   2:0] m_axi_awsize;
  wire [   1:0] m_axi_awburst;
  wire          m_axi_awlock;
  wire [   3:0] m_axi_awcache;
  wire [   2:0] m_axi_awprot;
  wire [   3:0] m_axi_awqos;
  wire          m_axi_awvalid;
  wire [ 255:0] m_axi_wdata;
  wire [  31:0] m_axi_wstrb;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  wire          m_axi_bready;
  wire [   3:0] m_axi_arid;
  wire [  31:0] m_axi_araddr;
  wire [   7:0] m_axi_arlen;
  wire [   2:0] m_axi_arsize;
  wire [   1:0] m_axi_arburst;
  wire          m_axi_arlock;
  wire [   3:0] m_axi_arcache;
  wire [   2:0] m_axi_arprot;
  wire [   3:0] m_axi_arqos;
  wire          m_axi_arvalid;
  wire          m_axi_rready;
  wire [   5:0] m_spad_rd_valid;
  wire [  83:0] m_spad_rd_addr;
  wire [   3:0] m_spad_wr_valid;
  wire [  55:0] m_spad_wr_addr;
  wire [1023:0] m_spad_wr_data;

  // Tie the payloads off, no property reads them. Every command targets AXI, so the
  // scratchpad port stays idle.
  rtm_dma #(
      .RD_FIFO_DEPTH(RD_FIFO_DEPTH),
      .WR_FIFO_DEPTH(WR_FIFO_DEPTH),
      .MAX_RD_OUT   (MAX_RD_OUT),
      .MAX_WR_OUT   (MAX_WR_OUT)
  ) u_dma (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (cmd_valid),
      .cmd_channel    (cmd_channel),
      .cmd_base       (cmd_base),
      .cmd_row_bytes  (cmd_row_bytes),
      .cmd_rows       (cmd_rows),
      .cmd_stride     (cmd_stride),
      .cmd_target     (1'b0),
      .ch_busy        (ch_busy),
      .abort          (abort_in),
      .clear          (clear),
      .count_clear    (count_clear),
      .drained        (drained),
      .err_valid      (err_valid),
      .err_channel    (err_channel),
      .err_addr       (err_addr),
      .err_resp       (err_resp),
      .stray_pulse    (stray_pulse),
      .rd_bytes       (rd_bytes),
      .wr_bytes       (wr_bytes),
      .cfg_attr       (cfg_attr),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_data      (m_rd_data),
      .m_rd_eol       (m_rd_eol),
      .m_rd_eof       (m_rd_eof),
      .s_wr_valid     (s_wr_valid),
      .s_wr_ready     (s_wr_ready),
      .s_wr_data      (1024'd0),
      .s_wr_eol       (s_wr_eol),
      .s_wr_eof       (s_wr_eof),
      .m_spad_rd_valid(m_spad_rd_valid),
      .m_spad_rd_ready(6'd0),
      .m_spad_rd_addr (m_spad_rd_addr),
      .m_spad_rd_resp (6'd0),
      .m_spad_rd_data (1536'd0),
      .m_spad_wr_valid(m_spad_wr_valid),
      .m_spad_wr_ready(4'd0),
      .m_spad_wr_addr (m_spad_wr_addr),
      .m_spad_wr_data (m_spad_wr_data),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (256'd0),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

  // Issue only commands the sequencer may issue, at small sizes
  always @(*) begin
    if (cmd_valid) begin
      assume (cmd_channel < 4'd10);
      assume (!ch_busy[cmd_channel]);
      assume (cmd_rows != 12'd0 && cmd_rows <= MAX_ROWS);
      assume (cmd_row_bytes != 16'd0 && cmd_row_bytes <= MAX_ROW_BYTES);
      assume (cmd_base[4:0] == 5'd0 && cmd_stride[4:0] == 5'd0);
    end
    if (clear) assume (drained);
  end

  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire b_fire = m_axi_bvalid & m_axi_bready;

  // Read bursts outstanding per ID, lengths queued in issue order
  reg [OUT_W-1:0] rd_id_out_reg[0:IDS-1];
  reg [BEAT_CNT_W-1:0] rd_id_beat_reg[0:IDS-1];
  reg [QUEUE_W-1:0] rd_id_head_reg[0:IDS-1];
  reg [QUEUE_W-1:0] rd_id_tail_reg[0:IDS-1];
  reg [7:0] rd_len_reg[0:IDS*QUEUE_D-1];
  reg [OUT_W-1:0] rd_out_reg;

  wire [OUT_W-1:0] r_id_out = rd_id_out_reg[m_axi_rid];
  wire [7:0] r_head_len = rd_len_reg[{m_axi_rid, rd_id_head_reg[m_axi_rid]}];
  wire r_known = (r_id_out != {OUT_W{1'b0}});
  wire r_legal = r_fire & r_known;
  wire r_stray = r_fire & ~r_known;
  wire r_done = r_legal & m_axi_rlast;

  integer id;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 0; id < IDS; id = id + 1) begin
        rd_id_out_reg[id]  <= {OUT_W{1'b0}};
        rd_id_beat_reg[id] <= {BEAT_CNT_W{1'b0}};
        rd_id_head_reg[id] <= {QUEUE_W{1'b0}};
        rd_id_tail_reg[id] <= {QUEUE_W{1'b0}};
      end
      rd_out_reg <= {OUT_W{1'b0}};
    end else begin
      if (ar_fire) begin
        rd_len_reg[{m_axi_arid, rd_id_tail_reg[m_axi_arid]}] <= m_axi_arlen;
        rd_id_tail_reg[m_axi_arid] <= rd_id_tail_reg[m_axi_arid] + 1'b1;
      end
      if (r_legal) begin
        rd_id_beat_reg[m_axi_rid] <= m_axi_rlast ? {BEAT_CNT_W{1'b0}} :
            rd_id_beat_reg[m_axi_rid] + 1'b1;
      end
      if (r_done) begin
        rd_id_head_reg[m_axi_rid] <= rd_id_head_reg[m_axi_rid] + 1'b1;
      end
      for (id = 0; id < IDS; id = id + 1) begin
        rd_id_out_reg[id] <= rd_id_out_reg[id] +
            {{(OUT_W - 1) {1'b0}}, ar_fire && m_axi_arid == id} -
            {{(OUT_W - 1) {1'b0}}, r_done && m_axi_rid == id};
      end
      rd_out_reg <= rd_out_reg + {{(OUT_W - 1) {1'b0}}, ar_fire} - {{(OUT_W - 1) {1'b0}}, r_done};
    end
  end

  // Write bursts in AW order, then waiting for their response per ID
  reg  [      3:0] aw_id_reg                                            [0:QUEUE_D-1];
  reg  [QUEUE_W:0] aw_head_reg;
  reg  [QUEUE_W:0] aw_tail_reg;
  reg  [OUT_W-1:0] b_wait_reg                                           [    0:IDS-1];
  reg  [OUT_W-1:0] wr_id_out_reg                                        [    0:IDS-1];
  reg  [OUT_W-1:0] wr_out_reg;

  wire             aw_queued = (aw_head_reg != aw_tail_reg);
  wire [      3:0] w_id = aw_id_reg[aw_head_reg[QUEUE_W-1:0]];
  wire             w_done = w_fire & m_axi_wlast & aw_queued;
  wire             b_known = (b_wait_reg[m_axi_bid] != {OUT_W{1'b0}});
  wire             b_busy = (wr_id_out_reg[m_axi_bid] != {OUT_W{1'b0}});
  wire             b_legal = b_fire & b_known;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head_reg <= {(QUEUE_W + 1) {1'b0}};
      aw_tail_reg <= {(QUEUE_W + 1) {1'b0}};
      for (id = 0; id < IDS; id = id + 1) begin
        b_wait_reg[id]    <= {OUT_W{1'b0}};
        wr_id_out_reg[id] <= {OUT_W{1'b0}};
      end
      wr_out_reg <= {OUT_W{1'b0}};
    end else begin
      if (aw_fire) begin
        aw_id_reg[aw_tail_reg[QUEUE_W-1:0]] <= m_axi_awid;
        aw_tail_reg <= aw_tail_reg + 1'b1;
      end
      if (w_done) begin
        aw_head_reg <= aw_head_reg + 1'b1;
      end
      for (id = 0; id < IDS; id = id + 1) begin
        b_wait_reg[id] <= b_wait_reg[id] +
            {{(OUT_W - 1) {1'b0}}, w_done && w_id == id} -
            {{(OUT_W - 1) {1'b0}}, b_legal && m_axi_bid == id};
        wr_id_out_reg[id] <= wr_id_out_reg[id] +
            {{(OUT_W - 1) {1'b0}}, aw_fire && m_axi_awid == id} -
            {{(OUT_W - 1) {1'b0}}, b_legal && m_axi_bid == id};
      end
      wr_out_reg <= wr_out_reg + {{(OUT_W - 1) {1'b0}}, aw_fire} - {{(OUT_W - 1) {1'b0}}, b_legal};
    end
  end

  // Answer with legal responses, a stray ID may carry anything
  reg       r_stall_reg;
  reg [3:0] r_id_reg;
  reg       r_last_reg;
  reg [1:0] r_resp_reg;
  reg       b_stall_reg;
  reg [3:0] b_id_reg;
  reg [1:0] b_resp_reg;
  always @(posedge clk) begin
    r_stall_reg <= rst_n & m_axi_rvalid & ~m_axi_rready;
    r_id_reg    <= m_axi_rid;
    r_last_reg  <= m_axi_rlast;
    r_resp_reg  <= m_axi_rresp;
    b_stall_reg <= rst_n & m_axi_bvalid & ~m_axi_bready;
    b_id_reg    <= m_axi_bid;
    b_resp_reg  <= m_axi_bresp;
  end

  always @(*) begin
    if (!rst_n) begin
      assume (!m_axi_rvalid && !m_axi_bvalid);
    end
    if (m_axi_rvalid && r_known) begin
      assume (m_axi_rlast == (rd_id_beat_reg[m_axi_rid] == r_head_len));
    end
    if (r_stall_reg && rst_n) begin
      assume (m_axi_rvalid && m_axi_rid == r_id_reg && m_axi_rlast == r_last_reg &&
              m_axi_rresp == r_resp_reg);
    end
    // An ID with a write outstanding is answered only after its last W beat
    if (m_axi_bvalid && b_busy) begin
      assume (b_known);
    end
    if (b_stall_reg && rst_n) begin
      assume (m_axi_bvalid && m_axi_bid == b_id_reg && m_axi_bresp == b_resp_reg);
    end
  end

  // Count beats in and out of the read channels
  reg [TOTAL_W-1:0] legal_beats_reg;
  reg [TOTAL_W-1:0] delivered_reg;
  integer channel;
  reg [3:0] delivered_now;
  always @(*) begin
    delivered_now = 4'd0;
    for (channel = 0; channel < 6; channel = channel + 1) begin
      delivered_now = delivered_now + {3'd0, m_rd_valid[channel] & m_rd_ready[channel]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      legal_beats_reg <= {TOTAL_W{1'b0}};
      delivered_reg   <= {TOTAL_W{1'b0}};
    end else begin
      legal_beats_reg <= legal_beats_reg + {{(TOTAL_W - 1) {1'b0}}, r_legal};
      delivered_reg   <= delivered_reg + {{(TOTAL_W - 4) {1'b0}}, delivered_now};
    end
  end

  // Check ready levels, the outstanding limits and that stray beats stay out
  always @(posedge clk) begin
    if (past_valid_reg && rst_n && past_rst_n_reg) begin
`ifdef RTM_FV_CHECK_READY
      a_ready_high : assert (m_axi_rready && m_axi_bready);
      a_w_after_aw : assert (!m_axi_wvalid || aw_queued);
`endif
`ifdef RTM_FV_CHECK_WRITE
      a_wr_limit : assert (wr_out_reg <= MAX_WR_OUT);
`endif
`ifdef RTM_FV_CHECK_READ
      a_rd_limit : assert (rd_out_reg <= MAX_RD_OUT);
`endif
`ifdef RTM_FV_CHECK_STRAY
      a_stray_kept_out : assert (delivered_reg <= legal_beats_reg);
`endif
    end
  end

`ifdef RTM_FV_NO_STRAY
  // Answer only IDs with a burst outstanding
  always @(*) begin
    if (m_axi_rvalid) assume (r_known);
    if (m_axi_bvalid) assume (b_known);
  end
`endif

  // Show traffic, a stray response and a refill after it
  always @(posedge clk) begin
    if (past_valid_reg && rst_n) begin
      c_rd_full : cover (rd_out_reg == MAX_RD_OUT);
      c_wr_full : cover (wr_out_reg == MAX_WR_OUT);
      c_stray : cover (r_stray && rd_out_reg != {OUT_W{1'b0}});
      c_delivered : cover (delivered_reg == 8'd2);
    end
  end

endmodule
