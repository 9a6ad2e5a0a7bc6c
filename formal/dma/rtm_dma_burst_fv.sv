// DMA burst harness

module rtm_dma_burst_fv #(
    parameter integer RD_FIFO_DEPTH = 16,
    parameter integer WR_FIFO_DEPTH = 16,
    parameter integer MAX_RD_OUT    = 16,
    parameter integer MAX_WR_OUT    = 16,
    parameter integer WALK_CHANNEL  = 5,
    parameter integer MIN_ROW_BYTES = 1,
    parameter integer MAX_ROW_BYTES = 512,
    parameter integer MAX_ROWS      = 3,
    parameter integer LIMIT_MASK    = 6'b100001,
    parameter integer LIMIT_REACH   = 0,
    parameter integer STRAY_CONTEXT = 1,
    parameter integer CONTEXT_FREE  = 0,
    parameter integer WALK_STRB     = 1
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
    input wire        id_context,
    input wire [ 5:0] m_rd_ready,
    input wire [ 4:0] s_wr_valid,

    // Memory side
    input wire       m_axi_awready,
    input wire       m_axi_wready,
    input wire       m_axi_arready,
    input wire [4:0] m_axi_rid,
    input wire [1:0] m_axi_rresp,
    input wire       m_axi_rlast,
    input wire       m_axi_rvalid
);

  `include "rtm_defs.vh"

  localparam integer NUM_RD = RTM_NUM_RD;
  localparam integer BURST_BEATS = 16;
  localparam integer PAGE_BEATS = 4096 / RTM_BEAT_BYTES;
  localparam integer OUT_W = 5;
  localparam integer AX_ID_LSB = 43;
  localparam [33:0] AXI_END = 34'h1_0000_0000;

  // Beats of a row
  function automatic [11:0] beats_of(input [15:0] bytes);
    beats_of = {1'b0, bytes[15:5]} + {11'd0, bytes[4:0] != 5'd0};
  endfunction

  // Beats of the next burst of a row, cut at 16, at the row end and at 4 KiB
  function automatic [11:0] burst_beats(input [31:0] addr, input [11:0] beats_left);
    reg [11:0] page_left;
    begin
      page_left = 12'(PAGE_BEATS) - {5'd0, addr[11:5]};
      burst_beats = beats_left;
      if (burst_beats > 12'(BURST_BEATS)) burst_beats = 12'(BURST_BEATS);
      if (burst_beats > page_left) burst_beats = page_left;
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

  // Every command goes to memory and no write is answered. The scratchpad is
  // never addressed, so it neither accepts nor answers.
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
      .cmd_target     (1'b0),
      .ch_busy        (ch_busy),
      .abort          (abort_in),
      .clear          (1'b0),
      .count_clear    (1'b0),
      .copy           (1'b0),
      .id_context     (id_context),
      .drained        (drained),
      .err_valid      (err_valid),
      .err_channel    (err_channel),
      .err_addr       (err_addr),
      .err_resp       (err_resp),
      .stray_pulse    (stray_pulse),
      .rd_bytes       (rd_bytes),
      .wr_bytes       (wr_bytes),
      .cfg_attr       (16'd0),
      .m_rd_valid     (m_rd_valid),
      .m_rd_ready     (m_rd_ready),
      .m_rd_data      (m_rd_data),
      .m_rd_eol       (m_rd_eol),
      .m_rd_eof       (m_rd_eof),
      .s_wr_valid     (s_wr_valid),
      .s_wr_ready     (s_wr_ready),
      .s_wr_data      (1280'd0),
      .s_wr_eol       (5'd0),
      .s_wr_eof       (5'd0),
      .m_spad_rd_valid(m_spad_rd_valid),
      .m_spad_rd_ready(6'd0),
      .m_spad_rd_addr (m_spad_rd_addr),
      .m_spad_rd_resp (6'd0),
      .m_spad_rd_data (1536'd0),
      .m_spad_wr_valid(m_spad_wr_valid),
      .m_spad_wr_ready(5'd0),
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
      .m_axi_bid      (5'd0),
      .m_axi_bresp    (2'd0),
      .m_axi_bvalid   (1'b0),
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

  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire [11:0] cmd_beats = beats_of(cmd_row_bytes);
  wire cmd_is_rd = cmd_channel < NUM_RD;

  // Hold R while it waits, as AXI requires
  reg       r_stall_reg;
  reg [4:0] r_id_reg;
  reg       r_last_reg;
  reg [1:0] r_resp_reg;
  always @(posedge clk) begin
    r_stall_reg <= rst_n & m_axi_rvalid & ~m_axi_rready;
    r_id_reg    <= m_axi_rid;
    r_last_reg  <= m_axi_rlast;
    r_resp_reg  <= m_axi_rresp;
  end

  always @(*) begin
    if (!rst_n) assume (!m_axi_rvalid);
    if (r_stall_reg && rst_n) begin
      assume (m_axi_rvalid && m_axi_rid == r_id_reg && m_axi_rlast == r_last_reg &&
              m_axi_rresp == r_resp_reg);
    end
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

`ifdef RTM_FV_LIMIT
  // Read bursts outstanding per ID and in total, and the beat count of the
  // oldest burst of each ID. Every burst of a command has the beats of a row,
  // because the harness places rows inside a 512-byte block.
  reg [OUT_W-1:0] id_out_reg [0:NUM_RD-1];
  reg [      3:0] id_beat_reg[0:NUM_RD-1];
  reg [      3:0] id_len_reg [0:NUM_RD-1];
  reg [OUT_W-1:0] rd_out_reg;
  reg             stop_reg;

  // Beats of the running context are real, beats of the other context stray
  wire            r_here = m_axi_rid[4] == id_context;
  wire            r_is_rd = m_axi_rid[3:0] < NUM_RD;
  wire [      2:0] r_idx = m_axi_rid[2:0];
  wire            r_legal = r_fire & r_here;
  wire            r_done = r_legal & m_axi_rlast;
  reg             r_legal_reg;

  integer id;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 0; id < NUM_RD; id = id + 1) begin
        id_out_reg[id]  <= {OUT_W{1'b0}};
        id_beat_reg[id] <= 4'd0;
        id_len_reg[id]  <= 4'd0;
      end
      rd_out_reg <= {OUT_W{1'b0}};
      stop_reg   <= 1'b0;
    end else begin
      for (id = 0; id < NUM_RD; id = id + 1) begin
        id_out_reg[id] <= id_out_reg[id] + {{(OUT_W - 1) {1'b0}}, ar_fire && m_axi_arid[3:0] == id} -
            {{(OUT_W - 1) {1'b0}}, r_done && m_axi_rid[3:0] == id};
        if (cmd_valid && cmd_channel == id) id_len_reg[id] <= 4'(cmd_beats - 12'd1);
      end
      if (r_legal) id_beat_reg[r_idx] <= m_axi_rlast ? 4'd0 : id_beat_reg[r_idx] + 4'd1;
      rd_out_reg <= rd_out_reg + {{(OUT_W - 1) {1'b0}}, ar_fire} -
          {{(OUT_W - 1) {1'b0}}, r_done};
      if (abort_in || (r_legal && m_axi_rresp[1])) stop_reg <= 1'b1;
    end
  end

  // Read commands on idle channels with nothing outstanding, none after an
  // abort or an error, and R of the running context only for an ID with a
  // burst outstanding. R of the other context may carry any channel.
  always @(*) begin
    if (cmd_valid) begin
      assume (cmd_is_rd && LIMIT_MASK[cmd_channel] && !ch_busy[cmd_channel] &&
              id_out_reg[cmd_channel[2:0]] == 0);
      assume (!stop_reg && !abort_in);
      assume (cmd_rows != 12'd0);
      assume (cmd_row_bytes != 16'd0 && {16'd0, cmd_row_bytes} <= MAX_ROW_BYTES);
      assume (cmd_base[8:0] == 9'd0 && cmd_stride[8:0] == 9'd0);
    end
    // Keep one context for the whole run unless the task lets it change between passes
    if (running && CONTEXT_FREE == 0) assume (id_context == context_prev_reg);
    if (m_axi_rvalid) begin
      assume (r_here || STRAY_CONTEXT != 0);
      if (r_here) begin
        assume (r_is_rd && id_out_reg[r_idx] != 0);
        assume (m_axi_rlast == (id_beat_reg[r_idx] == id_len_reg[r_idx]));
      end
    end
    assume (!s_wr_valid);
  end

  // At most 16 read bursts outstanding, so the next AR waits for an R last, and every AR
  // carries the context of its pass
  always @(*) begin
    if (running) begin
      a_rd_limit : assert (rd_out_reg <= MAX_RD_OUT);
      a_ar_held : assert (rd_out_reg != MAX_RD_OUT || r_done || !m_axi_arvalid);
      a_ar_context : assert (!m_axi_arvalid || m_axi_arid[4] == id_context);
    end
  end

  // Reach the limit, then the next AR once a burst has returned
  reg full_seen_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      full_seen_reg <= 1'b0;
    end else if (rd_out_reg == MAX_RD_OUT) begin
      full_seen_reg <= 1'b1;
    end
  end

  // Steer the cover run straight at the limit. Memory takes every AR at once
  // and answers only once 16 reads are out, and rows are one beat, so the
  // search stays short while the limit still holds and releases in the DMA.
  always @(*) begin
    if (LIMIT_REACH) begin
      assume (m_axi_arready && m_rd_ready == 6'h3f && !abort_in);
      assume (!m_axi_rvalid || (m_axi_rresp == 2'b00 &&
                                (full_seen_reg || rd_out_reg == MAX_RD_OUT)));
      if (cmd_valid) assume (cmd_row_bytes <= 16'd32 && cmd_rows <= 12'd16);
    end
  end

  always @(*) begin
    if (running) begin
      c_rd_full : cover (rd_out_reg == MAX_RD_OUT);
      c_ar_after_full : cover (full_seen_reg && rd_out_reg == MAX_RD_OUT - 1 && ar_fire);
    end
  end

  // Reach the limit in a pass of the other context, after a change that followed bursts
  reg ar_seen_reg;
  reg switched_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_seen_reg  <= 1'b0;
      switched_reg <= 1'b0;
    end else begin
      if (ar_fire) ar_seen_reg <= 1'b1;
      if (running && ar_seen_reg && id_context != context_prev_reg) switched_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (running && CONTEXT_FREE != 0) begin
      c_full_switched : cover (switched_reg && rd_out_reg == MAX_RD_OUT);
    end
  end

  // Tie the DMA's own burst counts to the port counts, which makes the limit
  // inductive. The DMA counts a burst from arbitration, so the AR skid buffer
  // holds bursts that memory has not taken yet, and it counts an R last one
  // cycle late, from its registered R beat.
  always @(posedge clk) begin
    if (!rst_n) begin
      r_legal_reg <= 1'b0;
    end else begin
      r_legal_reg <= r_legal;
    end
  end

  wire ar_out_valid = u_dma.u_ar.u_skid.out_valid_reg;
  wire ar_skid_valid = u_dma.u_ar.u_skid.skid_valid_reg;
  wire [4:0] ar_out_id = u_dma.u_ar.u_skid.out_data_reg[AX_ID_LSB+:5];
  wire [4:0] ar_skid_id = u_dma.u_ar.u_skid.skid_data_reg[AX_ID_LSB+:5];
  wire r_held = u_dma.u_resp.r_valid_reg;
  wire [3:0] r_held_id = u_dma.u_resp.r_id_reg[3:0];
  wire r_held_last = r_legal_reg && u_dma.u_resp.r_last_reg;
  wire [OUT_W-1:0] dma_out = u_dma.u_resp.rd_out_reg;
  wire [OUT_W:0] port_out = {1'b0, rd_out_reg} + {{OUT_W{1'b0}}, ar_out_valid} +
      {{OUT_W{1'b0}}, ar_skid_valid} + {{OUT_W{1'b0}}, r_held_last};

  // Sum the per-ID counts
  reg [OUT_W+2:0] id_out_sum;
  integer sum_id;
  always @(*) begin
    id_out_sum = {(OUT_W + 3) {1'b0}};
    for (sum_id = 0; sum_id < NUM_RD; sum_id = sum_id + 1) begin
      id_out_sum = id_out_sum + {3'd0, id_out_reg[sum_id]};
    end
  end

  // Check the totals, the queued IDs and the held R beat
  always @(*) begin
    if (past_valid_reg) begin
      a_dma_out_limit : assert (dma_out <= MAX_RD_OUT);
      a_dma_out : assert ({1'b0, dma_out} == port_out);
      a_id_out_sum : assert (id_out_sum == {3'd0, rd_out_reg});
      a_context : assert (!running || u_dma.context_reg == context_prev_reg);
      a_ar_out_id : assert (!ar_out_valid || (ar_out_id[3:0] < NUM_RD &&
                                              ar_out_id[4] == u_dma.context_reg));
      a_ar_skid_id : assert (!ar_skid_valid || (ar_skid_id[3:0] < NUM_RD &&
                                                ar_skid_id[4] == u_dma.context_reg));
      a_r_held : assert (u_dma.u_resp.r_ok == r_legal_reg);
    end
  end

  // Check the count of each ID
  genvar k;
  generate
    for (k = 0; k < NUM_RD; k = k + 1) begin : g_id_out
      wire [OUT_W:0] expected = {1'b0, id_out_reg[k]} +
          {{OUT_W{1'b0}}, r_held_last && r_held_id == k};

      always @(*) begin
        if (past_valid_reg) begin
          a_id_out : assert ({1'b0, u_dma.u_resp.rd_cnt_reg[k]} == expected);
        end
      end
    end
  endgenerate
`endif

`ifdef RTM_FV_WALK
  // Commands of up to MAX_ROWS rows to the channel under proof, inside the
  // 4 GiB space. Memory never answers, so a read walk stops once the FIFO is
  // spoken for and a write walk once 16 bursts wait for their response.
  localparam [3:0] WALK_ID = WALK_CHANNEL;
  localparam integer WALK_READ = WALK_CHANNEL < NUM_RD;
  localparam integer WALK_STREAM = WALK_READ ? 0 : WALK_CHANNEL - RTM_CH_WR0;

  // End of the last row of the command
  function automatic [33:0] window_end(input [31:0] base, input [31:0] stride, input [11:0] rows,
                                       input [11:0] beats);
    integer row;
    begin
      window_end = {2'b00, base} + {17'd0, beats, 5'd0};
      for (row = 1; row < MAX_ROWS; row = row + 1) begin
        if (rows > row) window_end = window_end + {2'b00, stride};
      end
    end
  endfunction

  // Take one command, and let memory and the stream run at full rate
  reg walk_seen_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_seen_reg <= 1'b0;
    end else if (cmd_valid) begin
      walk_seen_reg <= 1'b1;
    end
  end

  always @(*) begin
    assume (m_axi_arready && m_axi_awready && m_axi_wready && m_rd_ready == 6'h3f);
    if (cmd_valid) begin
      assume (cmd_channel == WALK_ID && !walk_seen_reg);
      assume (cmd_rows != 12'd0 && {20'd0, cmd_rows} <= MAX_ROWS);
      assume ({16'd0, cmd_row_bytes} >= MIN_ROW_BYTES && {16'd0, cmd_row_bytes} <= MAX_ROW_BYTES);
      assume (cmd_base[4:0] == 5'd0 && cmd_stride[4:0] == 5'd0);
      assume (window_end(cmd_base, cmd_stride, cmd_rows, cmd_beats) <= AXI_END);
    end
    assume (!abort_in && !m_axi_rvalid);
  end

  // Expected bursts, walked from the command fields
  reg  [31:0] addr_reg;
  reg  [31:0] next_row_reg;
  reg  [31:0] stride_reg;
  reg  [11:0] beats_reg;
  reg  [11:0] beats_left_reg;
  reg  [11:0] rows_left_reg;
  reg  [ 1:0] row_index_reg;
  reg  [ 4:0] tail_bytes_reg;
  reg  [11:0] rows_reg;

  wire [11:0] expected_beats = burst_beats(addr_reg, beats_left_reg);
  wire        walking = rows_left_reg != 12'd0;
  wire        walk_start = cmd_valid && cmd_channel == WALK_ID;
  wire        here = WALK_READ ? m_axi_arvalid : m_axi_awvalid;
  wire        fire = WALK_READ ? ar_fire : aw_fire;
  wire [ 4:0] burst_id = WALK_READ ? m_axi_arid : m_axi_awid;
  wire [31:0] burst_addr = WALK_READ ? m_axi_araddr : m_axi_awaddr;
  wire [ 7:0] burst_len = WALK_READ ? m_axi_arlen : m_axi_awlen;
  wire        row_end = expected_beats == beats_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_left_reg <= 12'd0;
    end else if (walk_start) begin
      addr_reg       <= cmd_base;
      next_row_reg   <= cmd_base + cmd_stride;
      stride_reg     <= cmd_stride;
      beats_reg      <= cmd_beats;
      beats_left_reg <= cmd_beats;
      rows_left_reg  <= cmd_rows;
      row_index_reg  <= 2'd0;
      tail_bytes_reg <= cmd_row_bytes[4:0];
      rows_reg       <= cmd_rows;
    end else if (fire && walking) begin
      if (row_end) begin
        addr_reg       <= next_row_reg;
        next_row_reg   <= next_row_reg + stride_reg;
        beats_left_reg <= beats_reg;
        rows_left_reg  <= rows_left_reg - 12'd1;
        row_index_reg  <= row_index_reg + 2'd1;
      end else begin
        addr_reg       <= addr_reg + {15'd0, expected_beats, 5'd0};
        beats_left_reg <= beats_left_reg - expected_beats;
      end
    end
  end

  // Every burst is the next one of the walk, inside its 4 KiB page
  always @(*) begin
    if (running) begin
      a_walk : assert (!here || (burst_id == {id_context, WALK_ID} && walking && burst_addr == addr_reg &&
                                 burst_len == 8'(expected_beats - 12'd1)));
      a_page : assert (!here || (burst_len[7:4] == 4'd0 &&
                                 {1'b0, burst_addr[11:5]} + {4'd0, burst_len[3:0]} < 8'(PAGE_BEATS)));
      a_one_direction : assert (WALK_READ ? !m_axi_awvalid && !m_axi_wvalid : !m_axi_arvalid);
    end
  end

  // Write stream beats owed by the command, and the byte strobes of the W
  // beats in row order
  reg  [11:0] stream_col_reg;
  reg  [11:0] stream_row_reg;
  reg  [11:0] w_col_reg;
  reg  [11:0] w_row_reg;

  wire        stream_fire = s_wr_valid[WALK_STREAM] && s_wr_ready[WALK_STREAM];
  wire        stream_eol = stream_col_reg == beats_reg - 12'd1;
  wire        w_eol = w_col_reg == beats_reg - 12'd1;
  wire [31:0] w_strb = (w_eol && tail_bytes_reg != 5'd0) ? ~(32'hffff_ffff << tail_bytes_reg) :
      32'hffff_ffff;

  always @(posedge clk) begin
    if (!rst_n || walk_start) begin
      stream_col_reg <= 12'd0;
      stream_row_reg <= 12'd0;
      w_col_reg      <= 12'd0;
      w_row_reg      <= 12'd0;
    end else begin
      if (stream_fire) begin
        stream_col_reg <= stream_eol ? 12'd0 : stream_col_reg + 12'd1;
        stream_row_reg <= stream_row_reg + {11'd0, stream_eol};
      end
      if (w_fire) begin
        w_col_reg <= w_eol ? 12'd0 : w_col_reg + 12'd1;
        w_row_reg <= w_row_reg + {11'd0, w_eol};
      end
    end
  end

  always @(*) begin
    if (WALK_READ) begin
      assume (s_wr_valid == 5'd0);
    end else begin
      assume (s_wr_valid == ((5'd1 << WALK_STREAM) & {5{s_wr_valid[WALK_STREAM]}}));
      assume (s_wr_valid[WALK_STREAM] == (walk_seen_reg && stream_row_reg != rows_reg));
    end
  end

  always @(*) begin
    if (running && !WALK_READ && WALK_STRB) begin
      a_w_strb : assert (!m_axi_wvalid || (w_row_reg != rows_reg && m_axi_wstrb == w_strb));
    end
  end

  // Reach the last burst of a command of MAX_ROWS rows, and a 16-beat burst
  // in its last row where rows are long enough
  always @(*) begin
    if (running) begin
      c_walked : cover (fire && rows_left_reg == 12'd1 && row_end &&
                        {20'd0, rows_reg} == MAX_ROWS);
      if (MAX_ROW_BYTES >= BURST_BEATS * RTM_BEAT_BYTES) begin
        c_last_row_full : cover (fire && {30'd0, row_index_reg} == MAX_ROWS - 1 &&
                                 burst_len == 8'(BURST_BEATS - 1));
      end
    end
  end
`endif

`ifdef RTM_FV_IDS
  // One command in the whole run, on any channel, and no response
  reg       cmd_seen_reg;
  reg [3:0] channel_reg;
  reg       context_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_seen_reg <= 1'b0;
    end else if (cmd_valid) begin
      cmd_seen_reg <= 1'b1;
      channel_reg  <= cmd_channel;
      context_reg  <= id_context;
    end
  end

  always @(*) begin
    if (cmd_valid) begin
      assume (!cmd_seen_reg && cmd_channel <= RTM_CH_WR4);
      assume (cmd_rows != 12'd0 && {20'd0, cmd_rows} <= MAX_ROWS);
      assume (cmd_row_bytes != 16'd0 && {16'd0, cmd_row_bytes} <= MAX_ROW_BYTES);
      assume (cmd_base[4:0] == 5'd0 && cmd_stride[4:0] == 5'd0);
    end
    assume (!abort_in && !m_axi_rvalid);
  end

  // Every burst carries the context and the channel number of the command as its ID
  always @(*) begin
    if (running) begin
      a_ar_id : assert (!m_axi_arvalid || (cmd_seen_reg && m_axi_arid == {context_reg, channel_reg} &&
                                           channel_reg < NUM_RD));
      a_aw_id : assert (!m_axi_awvalid || (cmd_seen_reg && m_axi_awid == {context_reg, channel_reg} &&
                                           channel_reg >= RTM_CH_WR0));
    end
  end

  genvar c;
  generate
    for (c = 0; c <= RTM_CH_WR4; c = c + 1) begin : g_id
      always @(*) begin
        if (running) begin
          c_id : cover ((m_axi_arvalid && m_axi_arid[3:0] == c) || (m_axi_awvalid && m_axi_awid[3:0] == c));
        end
      end
    end
  endgenerate

  // Reach a burst of each context
  always @(*) begin
    if (running) begin
      c_context0 : cover ((m_axi_arvalid && !m_axi_arid[4]) || (m_axi_awvalid && !m_axi_awid[4]));
      c_context1 : cover ((m_axi_arvalid && m_axi_arid[4]) || (m_axi_awvalid && m_axi_awid[4]));
    end
  end
`endif

endmodule
