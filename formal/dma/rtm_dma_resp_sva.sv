// DMA response accounting checker

module rtm_dma_resp_sva #(
    parameter integer MAX_RD_OUT = 16,
    parameter integer MAX_WR_OUT = 16
) (
    input wire        clk,
    input wire        rst_n,
    input wire        count_clear,
    input wire [31:0] rd_bytes,
    input wire [ 5:0] rd_stream_valid,
    input wire [ 5:0] rd_stream_ready,
    input wire [ 5:0] m_spad_rd_valid,
    input wire [ 5:0] m_spad_rd_ready,
    input wire [ 4:0] m_axi_awid,
    input wire        m_axi_awvalid,
    input wire        m_axi_awready,
    input wire        m_axi_wlast,
    input wire        m_axi_wvalid,
    input wire        m_axi_wready,
    input wire [ 4:0] m_axi_bid,
    input wire        m_axi_bvalid,
    input wire        m_axi_bready,
    input wire [ 4:0] m_axi_arid,
    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 4:0] m_axi_rid,
    input wire        m_axi_rlast,
    input wire        m_axi_rvalid,
    input wire        m_axi_rready
);

  localparam integer IDS = 32;
  localparam [31:0] BEAT_BYTES = 32;
  localparam integer AW_QUEUE_D = 64;

  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire b_fire = m_axi_bvalid & m_axi_bready;

  // Count bursts per ID as the memory sees them, ignoring stray responses
  integer rd_id_out[0:IDS-1];
  integer b_wait[0:IDS-1];
  reg [4:0] aw_queue[0:AW_QUEUE_D-1];
  integer aw_head;
  integer aw_held;
  integer rd_out;
  integer wr_out;
  integer legal_beats;
  integer delivered;
  integer channel;
  integer id;
  integer delivered_now;
  integer spad_now;
  reg legal_reg;
  reg [31:0] legal_bytes;

  wire r_legal = r_fire && rd_id_out[m_axi_rid] > 0;
  wire r_done = r_legal && m_axi_rlast;
  wire w_done = w_fire && m_axi_wlast && aw_held > 0;
  wire [4:0] w_id = aw_queue[aw_head];
  wire b_legal = b_fire && b_wait[m_axi_bid] > 0;

  // Count beats out of the read channels, to a stream or the copy path, and scratchpad reads
  // accepted
  always @(*) begin
    delivered_now = 0;
    spad_now = 0;
    for (channel = 0; channel < 6; channel = channel + 1) begin
      delivered_now = delivered_now +
          ((rd_stream_valid[channel] && rd_stream_ready[channel]) ? 1 : 0);
      spad_now = spad_now + ((m_spad_rd_valid[channel] && m_spad_rd_ready[channel]) ? 1 : 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 0; id < IDS; id = id + 1) begin
        rd_id_out[id] <= 0;
        b_wait[id]    <= 0;
      end
      aw_head     <= 0;
      aw_held     <= 0;
      rd_out      <= 0;
      wr_out      <= 0;
      legal_beats <= 0;
      delivered   <= 0;
    end else begin
      for (id = 0; id < IDS; id = id + 1) begin
        rd_id_out[id] <= rd_id_out[id] + ((ar_fire && {27'd0, m_axi_arid} == id) ? 1 : 0) -
            ((r_done && {27'd0, m_axi_rid} == id) ? 1 : 0);
        b_wait[id] <= b_wait[id] + ((w_done && {27'd0, w_id} == id) ? 1 : 0) -
            ((b_legal && {27'd0, m_axi_bid} == id) ? 1 : 0);
      end
      if (aw_fire) begin
        aw_queue[(aw_head+aw_held)%AW_QUEUE_D] <= m_axi_awid;
      end
      if (w_done) begin
        aw_head <= (aw_head + 1) % AW_QUEUE_D;
      end
      aw_held     <= aw_held + (aw_fire ? 1 : 0) - (w_done ? 1 : 0);
      rd_out      <= rd_out + (ar_fire ? 1 : 0) - (r_done ? 1 : 0);
      wr_out      <= wr_out + (aw_fire ? 1 : 0) - (b_legal ? 1 : 0);
      legal_beats <= legal_beats + (r_legal ? 1 : 0) + spad_now;
      delivered   <= delivered + delivered_now;
    end
  end

  // Check the limits hold when only real responses count
  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out <= MAX_RD_OUT);
  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out <= MAX_WR_OUT);

  // Check no stray beat ever reaches a read stream
  a_stray_kept_out :
  assert property (@(posedge clk) disable iff (!rst_n) delivered <= legal_beats);

  // Count the bytes of the R beats of a burst outstanding, one cycle later as the DMA
  // registers R
  always @(posedge clk) begin
    if (!rst_n) begin
      legal_reg <= 1'b0;
    end else begin
      legal_reg <= r_legal;
    end
    if (!rst_n || count_clear) begin
      legal_bytes <= 32'd0;
    end else if (legal_reg) begin
      legal_bytes <= legal_bytes + BEAT_BYTES;
    end
  end

  // Check the read byte count takes no stray beat
  a_rd_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) rd_bytes == legal_bytes);

endmodule

bind rtm_dma rtm_dma_resp_sva #(
    .MAX_RD_OUT(MAX_RD_OUT),
    .MAX_WR_OUT(MAX_WR_OUT)
) u_dma_resp_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .count_clear    (count_clear),
    .rd_bytes       (rd_bytes),
    .rd_stream_valid(rd_stream_valid),
    .rd_stream_ready(rd_stream_ready),
    .m_spad_rd_valid(m_spad_rd_valid),
    .m_spad_rd_ready(m_spad_rd_ready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rlast    (m_axi_rlast),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready)
);
