// DMA proof harness

module rtm_dma_fv #(
    parameter integer RD_FIFO_DEPTH = 16,
    parameter integer WR_FIFO_DEPTH = 16,
    parameter integer MAX_RD_OUT    = 2,
    parameter integer MAX_WR_OUT    = 2,
    parameter integer RD_CHANNELS   = 2,
    parameter integer WR_CHANNELS   = 2,
    parameter integer WR_SKIP       = 0,
    parameter integer MAX_ROW_BYTES = 128,
    parameter integer MAX_ROWS      = 2,
    parameter integer SPAD_KIB      = 512,
    parameter integer DRAIN_CYCLES  = 4,
    parameter integer DRAIN_BOUND   = 24,
    parameter integer COPY_ONLY     = 0,
    parameter integer DIRECTION     = 0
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
    input wire        cmd_target,
    input wire        abort_in,
    input wire        clear,
    input wire        count_clear,
    input wire        id_context,
    input wire        copy_in,
    input wire [15:0] cfg_attr,
    input wire [ 5:0] m_rd_ready,
    input wire [ 4:0] s_wr_valid,
    input wire [ 4:0] s_wr_eol,
    input wire [ 4:0] s_wr_eof,

    // Scratchpad side
    input wire [5:0] spad_rd_ready,
    input wire [4:0] spad_wr_ready,
    input wire [5:0] spad_rd_answer,

    // Memory side
    input wire       m_axi_awready,
    input wire       m_axi_wready,
    input wire [4:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire       m_axi_bvalid,
    input wire       m_axi_arready,
    input wire [4:0] m_axi_rid,
    input wire [1:0] m_axi_rresp,
    input wire       m_axi_rlast,
    input wire       m_axi_rvalid
);

  `include "rtm_defs.vh"

  localparam integer NUM_RD = RTM_NUM_RD;
  localparam integer NUM_WR = RTM_NUM_WR;
  localparam integer RD_IDS = 8;
  localparam integer DATA_W = RTM_AXI_DATA_W;
  localparam integer SPAD_ADDR_W = RTM_SPAD_ADDR_W;
  localparam integer SPAD_OUT = RTM_SPAD_RD_OUT;
  localparam integer SPAD_BEATS = SPAD_KIB * 1024 / RTM_BEAT_BYTES;
  localparam integer MAX_BEATS = (MAX_ROW_BYTES + RTM_BEAT_BYTES - 1) / RTM_BEAT_BYTES;
  localparam integer RD_Q_W = $clog2(MAX_RD_OUT + 1);
  localparam integer RD_Q_D = 1 << RD_Q_W;
  localparam integer WR_Q_W = $clog2(MAX_WR_OUT + 3);
  localparam integer WR_Q_D = 1 << WR_Q_W;
  localparam integer OUT_W = 5;
  localparam integer BEAT_CNT_W = 5;
  localparam integer AX_ID_LSB = 43;
  localparam integer AX_ADDR_LSB = 11;
  localparam integer AX_LEN_LSB = 7;
  localparam [33:0] AXI_END = 34'h1_0000_0000;
  localparam [33:0] SPAD_END = SPAD_KIB * 1024;

  // Beats of a row
  function automatic [11:0] beats_of(input [15:0] bytes);
    beats_of = {1'b0, bytes[15:5]} + {11'd0, bytes[4:0] != 5'd0};
  endfunction

  // Start of row y of a window, for y up to MAX_ROWS
  function automatic [33:0] row_start(input [31:0] base, input [31:0] stride, input [11:0] y);
    integer step;
    begin
      row_start = {2'b00, base};
      for (step = 1; step <= MAX_ROWS; step = step + 1) begin
        if (y >= step) row_start = row_start + {2'b00, stride};
      end
    end
  endfunction

  // Bursts the walker cuts from the rest of a row, which crosses at most one
  // page boundary
  function automatic [7:0] bursts_from(input [31:0] addr, input [11:0] beats);
    reg [11:0] page_left;
    begin
      page_left = 12'd128 - {5'd0, addr[11:5]};
      if (beats <= page_left) begin
        bursts_from = 8'((beats + 12'd15) >> 4);
      end else begin
        bursts_from = 8'((page_left + 12'd15) >> 4) + 8'((beats - page_left + 12'd15) >> 4);
      end
    end
  endfunction

  // Bursts of a walker still to hand out, the one in its output slot included
  function automatic [7:0] walker_bursts(input out_valid, input active, input [31:0] addr,
                                         input [11:0] beats_left, input [11:0] rows_left,
                                         input [31:0] next_row, input [31:0] stride,
                                         input [11:0] row_beats);
    integer row;
    reg [31:0] start;
    begin
      walker_bursts = {7'd0, out_valid};
      start = next_row;
      if (active) begin
        walker_bursts = walker_bursts + bursts_from(addr, beats_left);
        for (row = 1; row < MAX_ROWS; row = row + 1) begin
          if (row < rows_left) begin
            walker_bursts = walker_bursts + bursts_from(start, row_beats);
          end
          start = start + stride;
        end
      end
    end
  endfunction

  // Burst of beats inside row y of a window, and inside any row
  function automatic in_row(input [31:0] addr, input [4:0] beats, input [33:0] start,
                            input [11:0] row_beats);
    in_row = ({2'b00, addr} >= start) &&
        ({2'b00, addr} + {24'd0, beats, 5'd0} <= start + {17'd0, row_beats, 5'd0});
  endfunction

  function automatic in_window(input [31:0] addr, input [4:0] beats, input [31:0] base,
                               input [31:0] stride, input [11:0] rows, input [11:0] row_beats);
    integer y;
    begin
      in_window = 1'b0;
      for (y = 0; y < MAX_ROWS; y = y + 1) begin
        if (y < rows && in_row(addr, beats, row_start(base, stride, y), row_beats)) begin
          in_window = 1'b1;
        end
      end
    end
  endfunction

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
  wire checking = past_valid_reg;
  wire running = past_valid_reg && rst_n && past_rst_n_reg;

  wire [  10:0] ch_busy;
  wire          drained;
  wire          err_valid;
  wire [   3:0] err_channel;
  wire [  31:0] err_addr;
  wire [   1:0] err_resp;
  wire [   1:0] stray_pulse;
  wire [  31:0] rd_bytes;
  wire [  31:0] wr_bytes;
  wire [   5:0] m_rd_valid;
  wire [1535:0] m_rd_data;
  wire [   5:0] m_rd_eol;
  wire [   5:0] m_rd_eof;
  wire [   4:0] s_wr_ready;
  wire [   4:0] m_axi_awid;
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
  wire [   4:0] m_axi_arid;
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
  wire [   4:0] m_spad_wr_valid;
  wire [  69:0] m_spad_wr_addr;
  wire [1279:0] m_spad_wr_data;
  wire [   5:0] spad_rd_resp;
  wire [1535:0] spad_rd_data;
  wire [ 255:0] r_data;

  // Read data carry a tag of channel and sequence number in byte 0, the one
  // byte that the tail mask of a row never clears. Write data are read only by
  // the copy tasks, which mark the beats of the datapath with tag 8'hff.
`ifdef RTM_FV_COPY
  wire [1279:0] s_wr_data = {5{248'd0, 8'hff}};
`else
  wire [1279:0] s_wr_data = 1280'd0;
`endif

  rtm_dma #(
      .RD_FIFO_DEPTH(RD_FIFO_DEPTH),
      .WR_FIFO_DEPTH(WR_FIFO_DEPTH),
      .MAX_RD_OUT   (MAX_RD_OUT),
      .MAX_WR_OUT   (MAX_WR_OUT),
      .SPAD_EN      (1)
  ) u_dma (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (cmd_valid),
      .cmd_channel    (cmd_channel),
      .cmd_base       (cmd_base),
      .cmd_row_bytes  (cmd_row_bytes),
      .cmd_rows       (cmd_rows),
      .cmd_stride     (cmd_stride),
      .cmd_target     (cmd_target),
      .ch_busy        (ch_busy),
      .abort          (abort_in),
      .clear          (clear),
      .count_clear    (count_clear),
      .copy           (copy_in),
      .id_context     (id_context),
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
      .s_wr_data      (s_wr_data),
      .s_wr_eol       (s_wr_eol),
      .s_wr_eof       (s_wr_eof),
      .m_spad_rd_valid(m_spad_rd_valid),
      .m_spad_rd_ready(spad_rd_ready),
      .m_spad_rd_addr (m_spad_rd_addr),
      .m_spad_rd_resp (spad_rd_resp),
      .m_spad_rd_data (spad_rd_data),
      .m_spad_wr_valid(m_spad_wr_valid),
      .m_spad_wr_ready(spad_wr_ready),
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
      .m_axi_rdata    (r_data),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

  // Issue only commands the sequencer may issue, on the channels under proof
  wire [11:0] cmd_beats = beats_of(cmd_row_bytes);
  wire [33:0] cmd_end = row_start(cmd_base, cmd_stride, cmd_rows - 12'd1) + {17'd0, cmd_beats, 5'd0};
  wire cmd_is_rd = ({28'd0, cmd_channel} < RD_CHANNELS);
  wire cmd_is_wr = ({28'd0, cmd_channel} >= RTM_CH_WR0 + WR_SKIP) &&
      ({28'd0, cmd_channel} < RTM_CH_WR0 + WR_SKIP + WR_CHANNELS);

  always @(*) begin
    if (cmd_valid) begin
      assume (cmd_is_rd || cmd_is_wr);
      assume (!ch_busy[cmd_channel]);
      assume (cmd_rows != 12'd0 && {20'd0, cmd_rows} <= MAX_ROWS);
      assume (cmd_row_bytes != 16'd0 && {16'd0, cmd_row_bytes} <= MAX_ROW_BYTES);
      assume (cmd_base[4:0] == 5'd0 && cmd_stride[4:0] == 5'd0);
      assume (cmd_end <= (cmd_target ? SPAD_END : AXI_END));
    end
    // Clear only in the drain after an abort or an error, as the sequencer does
    if (clear) assume (drained && u_dma.halt);
`ifndef RTM_FV_COPY
    assume (!copy_in);
`endif
  end

  // Change the ID context only after a cycle with nothing outstanding, no channel busy and no
  // command, as the sequencer does between passes
  reg context_prev_reg;
  reg context_free_reg;
  always @(posedge clk) begin
    context_prev_reg <= id_context;
    context_free_reg <= drained && ch_busy == 11'd0 && !cmd_valid;
  end
  always @(*) begin
    if (running && id_context != context_prev_reg) assume (context_free_reg);
  end

  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire b_fire = m_axi_bvalid & m_axi_bready;

  // Read bursts outstanding per ID, lengths queued in issue order
  // Sized for every value of the low three ID bits, so no read is out of range
  reg  [     OUT_W-1:0] rd_id_out_reg    [0:RD_IDS-1];
  reg  [BEAT_CNT_W-1:0] rd_id_beat_reg   [0:RD_IDS-1];
  reg  [    RD_Q_W-1:0] rd_id_head_reg   [0:RD_IDS-1];
  reg  [    RD_Q_W-1:0] rd_id_tail_reg   [0:RD_IDS-1];
  reg  [           3:0] rd_len_reg       [0:RD_IDS*RD_Q_D-1];
  reg  [     OUT_W-1:0] rd_out_reg;

  // A response of the other context is stray whatever its channel
  wire [           3:0] r_channel = m_axi_rid[3:0];
  wire                  r_is_rd = (r_channel < NUM_RD) && (m_axi_rid[4] == id_context);
  wire [           2:0] r_idx = r_channel[2:0];
  wire [     OUT_W-1:0] r_id_out = r_is_rd ? rd_id_out_reg[r_idx] : {OUT_W{1'b0}};
  wire [           3:0] r_head_len = rd_len_reg[{r_idx, rd_id_head_reg[r_idx]}];
  wire                  r_known = (r_id_out != {OUT_W{1'b0}});
  wire                  r_legal = r_fire & r_known;
  wire                  r_stray = r_fire & ~r_known;
  wire                  r_done = r_legal & m_axi_rlast;

  integer id;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 0; id < RD_IDS; id = id + 1) begin
        rd_id_out_reg[id]  <= {OUT_W{1'b0}};
        rd_id_beat_reg[id] <= {BEAT_CNT_W{1'b0}};
        rd_id_head_reg[id] <= {RD_Q_W{1'b0}};
        rd_id_tail_reg[id] <= {RD_Q_W{1'b0}};
      end
      rd_out_reg <= {OUT_W{1'b0}};
    end else begin
      if (ar_fire && m_axi_arid[3:0] < NUM_RD) begin
        rd_len_reg[{m_axi_arid[2:0], rd_id_tail_reg[m_axi_arid[2:0]]}] <= m_axi_arlen[3:0];
        rd_id_tail_reg[m_axi_arid[2:0]] <= rd_id_tail_reg[m_axi_arid[2:0]] + 1'b1;
      end
      if (r_legal) begin
        rd_id_beat_reg[r_idx] <= m_axi_rlast ? {BEAT_CNT_W{1'b0}} : rd_id_beat_reg[r_idx] + 1'b1;
      end
      if (r_done) begin
        rd_id_head_reg[r_idx] <= rd_id_head_reg[r_idx] + 1'b1;
      end
      for (id = 0; id < RD_IDS; id = id + 1) begin
        rd_id_out_reg[id] <= rd_id_out_reg[id] +
            {{(OUT_W - 1) {1'b0}}, ar_fire && m_axi_arid[3:0] == id} -
            {{(OUT_W - 1) {1'b0}}, r_done && r_channel == id};
      end
      rd_out_reg <= rd_out_reg + {{(OUT_W - 1) {1'b0}}, ar_fire} - {{(OUT_W - 1) {1'b0}}, r_done};
    end
  end

  // Write bursts in AW order, then waiting for their response per ID
  reg  [           3:0] aw_id_reg        [0:WR_Q_D-1];
  reg  [        WR_Q_W:0] aw_head_reg;
  reg  [        WR_Q_W:0] aw_tail_reg;
  reg  [     OUT_W-1:0] b_wait_reg       [0:NUM_WR-1];
  reg  [     OUT_W-1:0] wr_id_out_reg    [0:NUM_WR-1];
  reg  [     OUT_W-1:0] wr_out_reg;

  wire                  aw_queued = (aw_head_reg != aw_tail_reg);
  wire [           3:0] w_id = aw_id_reg[aw_head_reg[WR_Q_W-1:0]];
  wire                  w_done = w_fire & m_axi_wlast & aw_queued;
  wire [           3:0] b_channel = m_axi_bid[3:0];
  wire                  b_is_wr = (b_channel >= RTM_CH_WR0) && (b_channel <= RTM_CH_WR4) &&
      (m_axi_bid[4] == id_context);
  wire [           2:0] b_idx = b_channel[2:0] - RTM_CH_WR0[2:0];
  wire [     OUT_W-1:0] b_wait = (b_idx < NUM_WR) ? b_wait_reg[b_idx] : {OUT_W{1'b0}};
  wire [     OUT_W-1:0] b_open = (b_idx < NUM_WR) ? wr_id_out_reg[b_idx] : {OUT_W{1'b0}};
  wire                  b_known = b_is_wr && (b_wait != {OUT_W{1'b0}});
  wire                  b_busy = b_is_wr && (b_open != {OUT_W{1'b0}});
  wire                  b_legal = b_fire & b_known;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head_reg <= {(WR_Q_W + 1) {1'b0}};
      aw_tail_reg <= {(WR_Q_W + 1) {1'b0}};
      for (id = 0; id < NUM_WR; id = id + 1) begin
        b_wait_reg[id]    <= {OUT_W{1'b0}};
        wr_id_out_reg[id] <= {OUT_W{1'b0}};
      end
      wr_out_reg <= {OUT_W{1'b0}};
    end else begin
      if (aw_fire) begin
        aw_id_reg[aw_tail_reg[WR_Q_W-1:0]] <= m_axi_awid[3:0];
        aw_tail_reg <= aw_tail_reg + 1'b1;
      end
      if (w_done) begin
        aw_head_reg <= aw_head_reg + 1'b1;
      end
      for (id = 0; id < NUM_WR; id = id + 1) begin
        b_wait_reg[id] <= b_wait_reg[id] +
            {{(OUT_W - 1) {1'b0}}, w_done && w_id == RTM_CH_WR0 + id} -
            {{(OUT_W - 1) {1'b0}}, b_legal && b_idx == id};
        wr_id_out_reg[id] <= wr_id_out_reg[id] +
            {{(OUT_W - 1) {1'b0}}, aw_fire && m_axi_awid[3:0] == RTM_CH_WR0 + id} -
            {{(OUT_W - 1) {1'b0}}, b_legal && b_idx == id};
      end
      wr_out_reg <= wr_out_reg + {{(OUT_W - 1) {1'b0}}, aw_fire} - {{(OUT_W - 1) {1'b0}}, b_legal};
    end
  end

  // Answer with legal responses, a stray ID may carry anything
  reg       r_stall_reg;
  reg [4:0] r_id_reg;
  reg       r_last_reg;
  reg [1:0] r_resp_reg;
  reg       b_stall_reg;
  reg [4:0] b_id_reg;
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
      assume (m_axi_rlast == ({{(BEAT_CNT_W - 4) {1'b0}}, r_head_len} == rd_id_beat_reg[r_idx]));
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

`ifdef RTM_FV_NO_STRAY
  // Answer only IDs with a burst outstanding
  always @(*) begin
    if (m_axi_rvalid) assume (r_known);
    if (m_axi_bvalid) assume (b_known);
  end
`endif

  // Scratchpad: any backpressure, read data in request order any number of
  // cycles after the handshake, at most SPAD_OUT reads in flight on a channel,
  // none from before a reset
  reg [2:0] spad_out_reg[0:NUM_RD-1];
  wire [NUM_RD-1:0] spad_rd_fire = m_spad_rd_valid & spad_rd_ready;
  wire [NUM_RD-1:0] spad_rd_idle;

  always @(*) begin
    if (!rst_n) assume (spad_rd_ready == 6'd0 && spad_wr_ready == 5'd0);
  end

  genvar c;
  generate
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_spad
      always @(posedge clk) begin
        if (!rst_n) begin
          spad_out_reg[c] <= 3'd0;
        end else begin
          spad_out_reg[c] <= spad_out_reg[c] + {2'd0, spad_rd_fire[c]} - {2'd0, spad_rd_resp[c]};
        end
      end
      always @(*) begin
        if ({29'd0, spad_out_reg[c]} >= SPAD_OUT) assume (!spad_rd_ready[c]);
      end
      assign spad_rd_idle[c] = (spad_out_reg[c] == 3'd0);
      assign spad_rd_resp[c] = spad_rd_answer[c] && !spad_rd_idle[c];
    end
  endgenerate

  // Tag every beat in byte 0, the one byte that the tail mask of a row never
  // clears, with its channel and its arrival number on that channel. Stray
  // beats carry channel 3, so channels 0 to 2 can be under proof.
  localparam integer SEQ_W = 6;
  localparam [1:0] STRAY_TAG = 2'd3;

  reg [SEQ_W-1:0] arrive_reg[0:RD_IDS-1];
  wire [7:0] r_tag = r_known ? {m_axi_rid[1:0], arrive_reg[r_idx]} : {STRAY_TAG, {SEQ_W{1'b0}}};
  assign r_data = {{(DATA_W - 8) {1'b0}}, r_tag};

  generate
    for (c = 0; c < RD_IDS; c = c + 1) begin : g_arrive
      wire spad_here;

      if (c < NUM_RD) begin : g_spad
        assign spad_here = spad_rd_resp[c];
        assign spad_rd_data[c*DATA_W+:DATA_W] = {
          {(DATA_W - 8) {1'b0}}, (c < RD_CHANNELS) ? c[1:0] : STRAY_TAG, arrive_reg[c]
        };
      end else begin : g_none
        assign spad_here = 1'b0;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          arrive_reg[c] <= {SEQ_W{1'b0}};
        end else if ((r_legal && r_idx == c) || spad_here) begin
          arrive_reg[c] <= arrive_reg[c] + 1'b1;
        end
      end
    end
  endgenerate

  // Beats may be dropped after an abort or an error response
  reg lossy_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      lossy_reg <= 1'b0;
    end else if (abort_in || (r_legal && m_axi_rresp[1]) || (b_legal && m_axi_bresp[1])) begin
      lossy_reg <= 1'b1;
    end
  end

  // Count the cycles since an abort in which memory and the scratchpad have nothing left to
  // answer
  reg       abort_seen_reg;
  reg [3:0] settled_reg;
  wire settled = abort_seen_reg && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      rd_out_reg == {OUT_W{1'b0}} && wr_out_reg == {OUT_W{1'b0}} && (&spad_rd_idle);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      abort_seen_reg <= 1'b0;
    end else if (abort_in) begin
      abort_seen_reg <= 1'b1;
    end
    if (!rst_n || !settled) begin
      settled_reg <= 4'd0;
    end else if (settled_reg != 4'd15) begin
      settled_reg <= settled_reg + 1'b1;
    end
  end

  // Check ready levels, reset, the outstanding limits and the drain
  always @(*) begin
    if (running) begin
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
`ifdef RTM_FV_CHECK_DRAIN
      a_drain_bound : assert (settled_reg < DRAIN_CYCLES || drained);
`endif
    end
`ifdef RTM_FV_CHECK_READY
    if (checking && !past_rst_n_reg) begin
      a_reset_quiet : assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                              !m_axi_rready && !m_axi_bready);
      a_reset_idle : assert (ch_busy == 11'd0);
    end
    if (checking && !rst_n && !past_rst_n_reg) begin
      a_reset_streams : assert (m_rd_valid == 6'd0 && s_wr_ready == 5'd0);
    end
    if (!rst_n) begin
      a_spad_reset_quiet : assert (m_spad_rd_valid == 6'd0 && m_spad_wr_valid == 5'd0);
    end
`endif
  end

`ifdef RTM_FV_CHECK_ROUTE
  // Every beat on a read stream carries the stream's own channel and comes
  // after the one before it, and without a loss it is the next one
  generate
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_route
      reg             seen_reg;
      reg [SEQ_W-1:0] last_reg;
      wire            fire = m_rd_valid[c] & m_rd_ready[c];
      wire [     7:0] tag = m_rd_data[c*DATA_W+:8];
      wire [SEQ_W-1:0] next = seen_reg ? last_reg + 1'b1 : {SEQ_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n) begin
          seen_reg <= 1'b0;
        end else if (fire) begin
          seen_reg <= 1'b1;
          last_reg <= tag[SEQ_W-1:0];
        end
      end

      always @(*) begin
        if (running) begin
          if (c < RD_CHANNELS) begin
            a_route_channel : assert (!fire || tag[7:SEQ_W] == c);
            a_route_order : assert (!fire || !seen_reg || tag[SEQ_W-1:0] > last_reg);
            a_route_next : assert (!fire || lossy_reg || tag[SEQ_W-1:0] == next);
          end else begin
            a_route_idle : assert (!m_rd_valid[c]);
          end
        end
      end
    end

    // Check the slices of the channels under proof. A slice is full (ready low) only while it
    // shows a beat and only after a cycle of ready low, and the channel stays busy while its
    // stream shows a beat.
    for (c = 0; c < RD_CHANNELS; c = c + 1) begin : g_slice
      if (c <= RTM_CH_RD3) begin : g_sliced
        reg  ready_reg;
        wire out_valid = u_dma.g_rd[c].u_chan.g_out_reg.u_out.valid_reg;
        wire slice_full = !u_dma.g_rd[c].u_chan.g_out_reg.u_out.ready_reg;

        always @(posedge clk) begin
          ready_reg <= m_rd_ready[c];
        end

        always @(*) begin
          if (running) begin
            a_slice_order : assert (!slice_full || out_valid);
            a_slice_rate : assert (!ready_reg || !slice_full);
            a_slice_busy : assert (!m_rd_valid[c] || ch_busy[c]);
          end
        end
      end
    end
  endgenerate
`endif

  // Show traffic, a stray response, the scratchpad, a delivered beat and a drain
  reg [1:0] spad_written_reg;
  reg       abort_in_flight_reg;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      abort_in_flight_reg <= 1'b0;
    end else if (abort_in && rd_out_reg != {OUT_W{1'b0}} && wr_out_reg != {OUT_W{1'b0}}) begin
      abort_in_flight_reg <= 1'b1;
    end
    if (!rst_n) begin
      spad_written_reg <= 2'd0;
    end else if ((m_spad_wr_valid[0] & spad_wr_ready[0]) && spad_written_reg != 2'd3) begin
      spad_written_reg <= spad_written_reg + 1'b1;
    end
  end

`ifndef RTM_FV_COPY
  always @(*) begin
    if (running) begin
      c_rd_full : cover (rd_out_reg == MAX_RD_OUT);
      c_wr_full : cover (wr_out_reg == MAX_WR_OUT);
      c_stray : cover (r_stray && rd_out_reg != {OUT_W{1'b0}});
      c_delivered : cover (m_rd_valid[1] && m_rd_ready[1] && m_rd_data[DATA_W+:8] == 8'h41);
      c_full_job : cover (m_rd_valid[0] && m_rd_ready[0] && m_rd_eof[0] &&
                          m_rd_data[7:0] == 8'(MAX_BEATS * MAX_ROWS - 1));
      c_spad_read : cover (m_rd_valid[0] && m_rd_ready[0] && u_dma.g_rd[0].u_chan.spad_reg);
      c_spad_write : cover (spad_written_reg == 2'd2);
      c_drained : cover (settled && drained && abort_in_flight_reg);
    end
  end
`endif

`ifdef RTM_FV_COPY
  // The datapath offers WR0 and WR1 only the beats that their commands still owe, so that
  // no beat of its own is left in a FIFO for the next copy
  wire [1:0] stream_owed;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_stream_owed
      reg  [3:0] owed_reg;
      wire [3:0] cmd_owed = (cmd_rows == 12'd2) ? {cmd_beats[2:0], 1'b0} : cmd_beats[3:0];

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          owed_reg <= 4'd0;
        end else if (cmd_valid && cmd_channel == RTM_CH_WR0 + c) begin
          owed_reg <= cmd_owed;
        end else if (s_wr_valid[c] && s_wr_ready[c]) begin
          owed_reg <= owed_reg - 4'd1;
        end
      end

      assign stream_owed[c] = (owed_reg != 4'd0);

      always @(*) begin
        if (s_wr_valid[c]) assume (stream_owed[c]);
      end
    end
  endgenerate

`ifdef RTM_FV_COPY_LOSSLESS
  // Run without abort and without error responses
  always @(*) begin
    assume (!abort_in && !clear);
    if (m_axi_rvalid && r_known) assume (!m_axi_rresp[1]);
    if (m_axi_bvalid && b_known) assume (!m_axi_bresp[1]);
  end
`endif

`ifdef RTM_FV_COPY_FAIR
  // Under a fair memory every channel and the scratchpad take what is offered at once, read
  // and write responses come without stray or error once they are owed, and nothing aborts
  wire b_owed = (b_wait_reg[0] != {OUT_W{1'b0}}) || (b_wait_reg[1] != {OUT_W{1'b0}}) ||
      (b_wait_reg[2] != {OUT_W{1'b0}}) || (b_wait_reg[3] != {OUT_W{1'b0}}) ||
      (b_wait_reg[4] != {OUT_W{1'b0}});
  integer fair_c;

  always @(*) begin
    assume (!abort_in && !clear);
    assume (m_rd_ready == 6'h3f && s_wr_valid[1:0] == stream_owed);
    if (rst_n) begin
      assume (m_axi_arready && m_axi_awready && m_axi_wready);
      assume (spad_wr_ready == 5'h1f && spad_rd_answer == 6'h3f);
      for (fair_c = 0; fair_c < NUM_RD; fair_c = fair_c + 1) begin
        assume (spad_rd_ready[fair_c] == ({29'd0, spad_out_reg[fair_c]} < SPAD_OUT));
      end
      assume (m_axi_rvalid == (rd_out_reg != {OUT_W{1'b0}}));
      assume (m_axi_bvalid == b_owed);
    end
    if (m_axi_rvalid) assume (r_known && m_axi_rresp == 2'b00);
    if (m_axi_bvalid) assume (b_known && m_axi_bresp == 2'b00);
  end
`endif

  // Follow the copy from the read channels to the write channels
  wire [1:0] copy_arrive;
  wire [11:0] copy_seq;
  wire [1:0] copy_spad_fire;
  wire [15:0] copy_spad_tag;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_copy_port
      localparam integer SOURCE = (c == 0) ? RTM_COPY_BLOCK_RD : RTM_COPY_FLOW_RD;
      localparam integer TARGET = ((c == 0) ? RTM_COPY_BLOCK_WR : RTM_COPY_FLOW_WR) - RTM_CH_WR0;

      assign copy_arrive[c] = (r_legal && r_idx == SOURCE) || spad_rd_resp[SOURCE];
      assign copy_seq[c*SEQ_W+:SEQ_W] = arrive_reg[SOURCE];
      assign copy_spad_fire[c] = m_spad_wr_valid[TARGET] & spad_wr_ready[TARGET];
      assign copy_spad_tag[c*8+:8] = m_spad_wr_data[TARGET*DATA_W+:8];
    end
  endgenerate

  rtm_dma_copy_fv #(
      .MAX_RD_OUT (MAX_RD_OUT),
      .MAX_WR_OUT (MAX_WR_OUT),
`ifdef RTM_FV_COPY_FAIR
      .FAIR       (1),
`else
      .FAIR       (0),
`endif
      .COPY_ONLY  (COPY_ONLY),
      .DIRECTION  (DIRECTION),
      .DRAIN_BOUND(DRAIN_BOUND)
  ) u_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running),
      .copy         (copy_in),
      .cmd_valid    (cmd_valid),
      .cmd_channel  (cmd_channel),
      .cmd_row_bytes(cmd_row_bytes),
      .cmd_rows     (cmd_rows),
      .cmd_stride   (cmd_stride),
      .cmd_target   (cmd_target),
      .id_context   (id_context),
      .ch_busy      (ch_busy),
      .halt         (u_dma.halt),
      .clear        (clear),
      .lossy_event  (abort_in || (r_legal && m_axi_rresp[1]) || (b_legal && m_axi_bresp[1])),
      .src_arrive   (copy_arrive),
      .src_seq      (copy_seq),
      .w_fire       (w_fire),
      .w_id         (w_id),
      .w_queued     (aw_queued),
      .w_tag        (m_axi_wdata[7:0]),
      .spad_wr_fire (copy_spad_fire),
      .spad_wr_tag  (copy_spad_tag),
      .m_rd_valid   (m_rd_valid),
      .s_wr_ready   (s_wr_ready),
      .rd_out       (rd_out_reg),
      .wr_out       (wr_out_reg),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arid   (m_axi_arid),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awid   (m_axi_awid),
      .m_axi_wvalid (m_axi_wvalid)
  );
`endif

`ifdef RTM_FV_WINDOW
  // Windows of the write commands, and the invariants that carry them from
  // the command through the walkers and the AW skid buffer to the ports
  wire [ 3:0] aw_out_id = u_dma.u_aw.u_skid.out_data_reg[AX_ID_LSB+:4];
  wire [31:0] aw_out_addr = u_dma.u_aw.u_skid.out_data_reg[AX_ADDR_LSB+:32];
  wire [ 3:0] aw_out_len = u_dma.u_aw.u_skid.out_data_reg[AX_LEN_LSB+:4];
  wire [ 3:0] aw_skid_id = u_dma.u_aw.u_skid.skid_data_reg[AX_ID_LSB+:4];
  wire [31:0] aw_skid_addr = u_dma.u_aw.u_skid.skid_data_reg[AX_ADDR_LSB+:32];
  wire [ 3:0] aw_skid_len = u_dma.u_aw.u_skid.skid_data_reg[AX_LEN_LSB+:4];
  wire        aw_out_valid = u_dma.u_aw.u_skid.out_valid_reg;
  wire        aw_skid_valid = u_dma.u_aw.u_skid.skid_valid_reg;
  wire [ 7:0] wr_cnt_sum = 8'(u_dma.u_resp.wr_cnt_reg[0]) + 8'(u_dma.u_resp.wr_cnt_reg[1]) +
      8'(u_dma.u_resp.wr_cnt_reg[2]) + 8'(u_dma.u_resp.wr_cnt_reg[3]) +
      8'(u_dma.u_resp.wr_cnt_reg[4]);

  always @(*) begin
    if (checking) begin
      a_aw_skid_order : assert (!aw_skid_valid || aw_out_valid);
      a_aw_out_id : assert (!aw_out_valid || (aw_out_id >= RTM_CH_WR0 && aw_out_id <= RTM_CH_WR4));
      a_aw_skid_id : assert (!aw_skid_valid || (aw_skid_id >= RTM_CH_WR0 && aw_skid_id <= RTM_CH_WR4));
      a_wr_out_sum : assert (8'(u_dma.u_resp.wr_out_reg) ==
          wr_cnt_sum + {7'd0, aw_out_valid} + {7'd0, aw_skid_valid});
    end
  end

  generate
    for (c = 0; c < NUM_WR; c = c + 1) begin : g_window
      reg         valid_reg;
      reg  [31:0] base_reg;
      reg  [31:0] stride_reg;
      reg  [11:0] beats_reg;
      reg  [11:0] rows_reg;
      reg         spad_reg;

      wire        start = cmd_valid && (cmd_channel == RTM_CH_WR0 + c);
      wire [33:0] window_end = row_start(base_reg, stride_reg, rows_reg - 12'd1) +
          {17'd0, beats_reg, 5'd0};

      // Walker state
      wire        issue_active = u_dma.g_wr[c].u_chan.u_issue.active_reg;
      wire [31:0] issue_addr = u_dma.g_wr[c].u_chan.u_issue.addr_reg;
      wire [31:0] issue_next_row = u_dma.g_wr[c].u_chan.u_issue.next_row_reg;
      wire [31:0] issue_stride = u_dma.g_wr[c].u_chan.u_issue.stride_reg;
      wire [11:0] issue_row_beats = u_dma.g_wr[c].u_chan.u_issue.row_beats_reg;
      wire [11:0] issue_beats_left = u_dma.g_wr[c].u_chan.u_issue.beats_left_reg;
      wire [11:0] issue_rows_left = u_dma.g_wr[c].u_chan.u_issue.rows_left_reg;
      wire        issue_out_valid = u_dma.g_wr[c].u_chan.u_issue.out_valid_reg;
      wire [31:0] issue_out_addr = u_dma.g_wr[c].u_chan.u_issue.out_addr_reg;
      wire [ 3:0] issue_out_len = u_dma.g_wr[c].u_chan.u_issue.out_len_reg;
      wire        issue_out_last = u_dma.g_wr[c].u_chan.u_issue.out_last_reg;

      wire        ret_active = u_dma.g_wr[c].u_chan.u_return.active_reg;
      wire [31:0] ret_addr = u_dma.g_wr[c].u_chan.u_return.addr_reg;
      wire [31:0] ret_next_row = u_dma.g_wr[c].u_chan.u_return.next_row_reg;
      wire [31:0] ret_stride = u_dma.g_wr[c].u_chan.u_return.stride_reg;
      wire [11:0] ret_row_beats = u_dma.g_wr[c].u_chan.u_return.row_beats_reg;
      wire [11:0] ret_beats_left = u_dma.g_wr[c].u_chan.u_return.beats_left_reg;
      wire [11:0] ret_rows_left = u_dma.g_wr[c].u_chan.u_return.rows_left_reg;
      wire        ret_out_valid = u_dma.g_wr[c].u_chan.u_return.out_valid_reg;
      wire [ 3:0] ret_out_len = u_dma.g_wr[c].u_chan.u_return.out_len_reg;
      wire        ret_out_last = u_dma.g_wr[c].u_chan.u_return.out_last_reg;

      wire        chan_busy = u_dma.g_wr[c].u_chan.busy_reg;
      wire        chan_spad = u_dma.g_wr[c].u_chan.spad_reg;
      wire [ 3:0] chan_spad_beat = u_dma.g_wr[c].u_chan.spad_beat_reg;
      wire [ 7:0] chan_out = 8'(u_dma.u_resp.wr_cnt_reg[c]);

      // Bursts of this channel in the AW skid buffer
      wire        out_here = aw_out_valid && aw_out_id == RTM_CH_WR0 + c;
      wire        skid_here = aw_skid_valid && aw_skid_id == RTM_CH_WR0 + c;

      // Capture the command
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else if (start) begin
          valid_reg  <= 1'b1;
          base_reg   <= cmd_base;
          stride_reg <= cmd_stride;
          beats_reg  <= cmd_beats;
          rows_reg   <= cmd_rows;
          spad_reg   <= cmd_target;
        end
      end

      // Bursts each walker has still to hand out, and those between them
      wire [7:0] issue_bursts = walker_bursts(issue_out_valid, issue_active, issue_addr,
          issue_beats_left, issue_rows_left, issue_next_row, issue_stride, issue_row_beats);
      wire [7:0] ret_bursts = walker_bursts(ret_out_valid, ret_active, ret_addr, ret_beats_left,
          ret_rows_left, ret_next_row, ret_stride, ret_row_beats);
      wire [7:0] queued = {7'd0, out_here} + {7'd0, skid_here} + chan_out;

      wire        issue_ok = !issue_active || (issue_stride == stride_reg &&
          issue_row_beats == beats_reg && issue_rows_left != 12'd0 && issue_rows_left <= rows_reg &&
          issue_beats_left != 12'd0 && issue_beats_left <= beats_reg &&
          {2'b00, issue_addr} == row_start(base_reg, stride_reg, rows_reg - issue_rows_left) +
              {17'd0, beats_reg - issue_beats_left, 5'd0} &&
          issue_next_row == 32'(row_start(base_reg, stride_reg, rows_reg - issue_rows_left + 12'd1)));
      wire        ret_ok = !ret_active || (ret_stride == stride_reg &&
          ret_row_beats == beats_reg && ret_rows_left != 12'd0 && ret_rows_left <= rows_reg &&
          ret_beats_left != 12'd0 && ret_beats_left <= beats_reg &&
          {2'b00, ret_addr} == row_start(base_reg, stride_reg, rows_reg - ret_rows_left) +
              {17'd0, beats_reg - ret_beats_left, 5'd0} &&
          ret_next_row == 32'(row_start(base_reg, stride_reg, rows_reg - ret_rows_left + 12'd1)));
      wire        issue_out_ok = !issue_out_valid || (issue_out_last == !issue_active &&
          in_window(issue_out_addr, {1'b0, issue_out_len} + 5'd1, base_reg, stride_reg, rows_reg,
                    beats_reg));
      wire        ret_out_ok = !ret_out_valid || ret_out_last == !ret_active;

      // Scratchpad beat address
      wire [SPAD_ADDR_W-1:0] spad_addr = m_spad_wr_addr[c*SPAD_ADDR_W+:SPAD_ADDR_W];

      always @(*) begin
        if (checking) begin
          a_unused : assert ((c >= WR_SKIP && c < WR_SKIP + WR_CHANNELS) || !valid_reg);
          a_idle : assert (valid_reg || (!issue_active && !issue_out_valid && !ret_active &&
                                         !ret_out_valid && !chan_busy && !chan_spad &&
                                         !out_here && !skid_here && chan_out == 8'd0));
          a_command : assert (!valid_reg || (rows_reg != 12'd0 && {20'd0, rows_reg} <= MAX_ROWS &&
              beats_reg != 12'd0 && {20'd0, beats_reg} <= MAX_BEATS && base_reg[4:0] == 5'd0 &&
              stride_reg[4:0] == 5'd0 && window_end <= (spad_reg ? SPAD_END : AXI_END)));
          a_issue_walk : assert (!valid_reg || (issue_ok && issue_out_ok));
          a_return_walk : assert (!valid_reg || (ret_ok && ret_out_ok));
          a_axi_count : assert (!valid_reg || chan_spad || (ret_bursts == issue_bursts + queued &&
                                                            chan_busy == (ret_bursts != 8'd0)));
          a_spad_count : assert (!valid_reg || !chan_spad || (spad_reg && queued == 8'd0 &&
                                                             chan_busy == (issue_bursts != 8'd0)));
          a_spad_beat : assert (issue_out_valid && chan_spad ?
              chan_spad_beat <= issue_out_len : chan_spad_beat == 4'd0);
          a_out_window : assert (!out_here || (valid_reg && !chan_spad &&
              in_window(aw_out_addr, {1'b0, aw_out_len} + 5'd1, base_reg, stride_reg, rows_reg,
                        beats_reg)));
          a_skid_window : assert (!skid_here || (valid_reg && !chan_spad &&
              in_window(aw_skid_addr, {1'b0, aw_skid_len} + 5'd1, base_reg, stride_reg, rows_reg,
                        beats_reg)));

          // Every AW burst and every scratchpad write inside the window
          a_aw_window : assert (!(m_axi_awvalid && m_axi_awid[3:0] == RTM_CH_WR0 + c) ||
              (valid_reg && m_axi_awlen[7:4] == 4'd0 &&
               in_window(m_axi_awaddr, {1'b0, m_axi_awlen[3:0]} + 5'd1, base_reg, stride_reg,
                         rows_reg, beats_reg)));
          a_spad_wr_window : assert (!m_spad_wr_valid[c] || (valid_reg &&
              {18'd0, spad_addr} < SPAD_BEATS &&
              in_window({13'd0, spad_addr, 5'd0}, 5'd1, base_reg, stride_reg, rows_reg, beats_reg)));
        end
      end
    end
  endgenerate
`endif

endmodule
