// DMA write window, read routing and drain checker

module rtm_dma_path_sva #(
    parameter integer SPAD_EN      = 1,
    parameter integer SPAD_KIB     = 512,
    parameter integer DRAIN_CYCLES = 4
) (
    input wire clk,
    input wire rst_n,

    input wire        cmd_valid,
    input wire [ 3:0] cmd_channel,
    input wire [31:0] cmd_base,
    input wire [15:0] cmd_row_bytes,
    input wire [11:0] cmd_rows,
    input wire [31:0] cmd_stride,
    input wire        cmd_target,
    input wire [10:0] ch_busy,
    // Port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input wire        clear,
    input wire        drained,
    input wire        halt,

    input wire [   5:0] m_rd_valid,
    input wire [   4:0] s_wr_ready,
    input wire [   5:0] rd_stream_valid,
    input wire [   5:0] rd_stream_ready,
    input wire [1535:0] rd_stream_data,
    input wire [   5:0] rd_stream_eol,

    input wire [      5:0] m_spad_rd_valid,
    input wire [      5:0] m_spad_rd_ready,
    input wire [      5:0] m_spad_rd_resp,
    input wire [6*256-1:0] m_spad_rd_data,
    input wire [      4:0] m_spad_wr_valid,
    input wire [ 5*14-1:0] m_spad_wr_addr,

    input wire [ 4:0] m_axi_awid,
    input wire [31:0] m_axi_awaddr,
    input wire [ 7:0] m_axi_awlen,
    input wire        m_axi_awvalid,
    input wire        m_axi_awready,
    input wire        m_axi_wvalid,
    input wire [ 4:0] m_axi_bid,
    input wire        m_axi_bvalid,
    input wire        m_axi_bready,
    input wire [ 4:0] m_axi_arid,
    input wire        m_axi_arvalid,
    input wire        m_axi_arready,

    input wire [  4:0] m_axi_rid,
    input wire [255:0] m_axi_rdata,
    // Only the error bit is read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         m_axi_rlast,
    input wire         m_axi_rvalid,
    input wire         m_axi_rready
);

  localparam integer DATA_W = 256;
  localparam integer NUM_RD = 6;
  localparam integer NUM_WR = 5;
  localparam [3:0] CH_WR0 = 4'd6;
  localparam integer SPAD_ADDR_W = 14;
  localparam longint BEAT_BYTES = 32;
  localparam integer QUEUE_DEPTH = 256;
  localparam integer IDS = 32;
  localparam longint SPAD_BYTES = longint'(SPAD_KIB) * 1024;

  // Burst of len_bytes at addr inside one row of the window. The row with the
  // last start at or below addr has the furthest end, so it is the only one tried.
  function automatic bit in_window(longint addr, longint len_bytes, longint base, longint stride,
                                   longint rows, longint row_bytes);
    longint y;
    if (addr < base) return 1'b0;
    y = (stride == 0) ? 0 : (addr - base) / stride;
    if (y > rows - 1) y = rows - 1;
    return addr + len_bytes <= base + y * stride + row_bytes;
  endfunction

  // Reset level at the previous edge, cleared at time zero
  reg resetting_reg;

  initial resetting_reg = 1'b0;

  always @(posedge clk) begin
    resetting_reg <= !rst_n;
  end

  // Nothing is accepted in reset and no command survives it
  a_reset_streams :
  assert property (@(posedge clk) !rst_n && resetting_reg |-> m_rd_valid == 6'd0 && s_wr_ready == 5'd0);
  a_reset_idle :
  assert property (@(posedge clk) resetting_reg |-> ch_busy == 11'd0);

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // Bursts outstanding per ID from the address handshake to the last beat or the
  // response. A response in the handshake cycle of the only burst of its ID is stray.
  integer rd_id_out[0:IDS-1];
  integer wr_id_out[0:IDS-1];
  integer rd_total;
  integer wr_total;
  integer id;

  wire r_legal = r_fire && rd_id_out[m_axi_rid] > 0;
  wire b_legal = b_fire && wr_id_out[m_axi_bid] > 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 0; id < IDS; id = id + 1) begin
        rd_id_out[id] <= 0;
        wr_id_out[id] <= 0;
      end
      rd_total <= 0;
      wr_total <= 0;
    end else begin
      for (id = 0; id < IDS; id = id + 1) begin
        rd_id_out[id] <= rd_id_out[id] + ((ar_fire && {27'd0, m_axi_arid} == id) ? 1 : 0) -
            ((r_legal && m_axi_rlast && {27'd0, m_axi_rid} == id) ? 1 : 0);
        wr_id_out[id] <= wr_id_out[id] + ((aw_fire && {27'd0, m_axi_awid} == id) ? 1 : 0) -
            ((b_legal && {27'd0, m_axi_bid} == id) ? 1 : 0);
      end
      rd_total <= rd_total + (ar_fire ? 1 : 0) - ((r_legal && m_axi_rlast) ? 1 : 0);
      wr_total <= wr_total + (aw_fire ? 1 : 0) - (b_legal ? 1 : 0);
    end
  end

  // Drain: once memory has answered every request after an abort, drained
  // follows within DRAIN_CYCLES cycles
  reg     abort_seen_reg;
  integer settled_cycles;
  wire settled = abort_seen_reg && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      rd_total == 0 && wr_total == 0;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      abort_seen_reg <= 1'b0;
    end else if (abort) begin
      abort_seen_reg <= 1'b1;
    end
    if (!rst_n || !settled) begin
      settled_cycles <= 0;
    end else begin
      settled_cycles <= settled_cycles + 1;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) settled_cycles >= DRAIN_CYCLES |-> drained);

  // Registered R beat, as the DMA takes it
  reg               beat_valid_reg;
  reg [        3:0] beat_id_reg;
  reg [DATA_W-1:0] beat_data_reg;
  reg               beat_err_reg;

  always @(posedge clk) begin
    beat_valid_reg <= rst_n && r_legal;
    beat_id_reg    <= m_axi_rid[3:0];
    beat_data_reg  <= m_axi_rdata;
    beat_err_reg   <= m_axi_rresp[1];
  end

  genvar c;
  generate
    // Every write burst and scratchpad write inside the window of its command
    for (c = 0; c < NUM_WR; c = c + 1) begin : g_window
      reg     valid_reg;
      reg     spad_reg;
      longint base_reg;
      longint stride_reg;
      longint rows_reg;
      longint row_bytes_reg;

      wire start = rst_n && cmd_valid && cmd_channel == CH_WR0 + c && !ch_busy[CH_WR0+c] &&
          (!cmd_target || SPAD_EN != 0);
      wire [SPAD_ADDR_W-1:0] spad_addr = m_spad_wr_addr[c*SPAD_ADDR_W+:SPAD_ADDR_W];
      wire aw_here = m_axi_awvalid && m_axi_awid[3:0] == CH_WR0 + c;
      wire aw_inside = in_window(longint'(m_axi_awaddr), (longint'(m_axi_awlen) + 1) * BEAT_BYTES,
                                 base_reg, stride_reg, rows_reg, row_bytes_reg);
      wire spad_inside = in_window(longint'(spad_addr) * BEAT_BYTES, BEAT_BYTES, base_reg,
                                   stride_reg, rows_reg, row_bytes_reg) &&
          longint'(spad_addr) * BEAT_BYTES < SPAD_BYTES;

      // Capture the command, rows rounded up to whole beats
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else if (start) begin
          valid_reg     <= 1'b1;
          spad_reg      <= cmd_target;
          base_reg      <= longint'(cmd_base);
          stride_reg    <= longint'(cmd_stride);
          rows_reg      <= longint'(cmd_rows);
          row_bytes_reg <= (longint'(cmd_row_bytes) + BEAT_BYTES - 1) / BEAT_BYTES * BEAT_BYTES;
        end
      end

      a_aw_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          aw_here |-> valid_reg && !spad_reg && aw_inside);
      a_spad_wr_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_spad_wr_valid[c] |-> valid_reg && spad_reg && spad_inside);
    end

    // Every read beat leaves the channel of its ID, to the datapath or the copy
    // path, in order, unless the DMA halted or memory answered with an error
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_route
      reg     [DATA_W-1:0] queue_reg     [0:QUEUE_DEPTH-1];
      integer              head;
      integer              tail;
      integer              spad_out;
      reg                  spad_ret_reg;
      reg     [DATA_W-1:0] spad_data_reg;
      reg     [       4:0] tail_bytes_reg;
      reg     [DATA_W-1:0] mask;
      integer              byte_index;

      wire start = rst_n && cmd_valid && cmd_channel == c && !ch_busy[c] &&
          (!cmd_target || SPAD_EN != 0);
      wire spad_fire = m_spad_rd_valid[c] && m_spad_rd_ready[c];
      wire spad_ret = m_spad_rd_resp[c] && spad_out > 0;
      wire axi_push = beat_valid_reg && beat_id_reg == c && !beat_err_reg && !halt;
      wire spad_push = spad_ret_reg && !halt;
      wire fire = rd_stream_valid[c] && rd_stream_ready[c];
      wire queued = head != tail;

      // Keep the expected beat a signal of its own, so that the assertion
      // samples one beat. Verilator folds a plain wire into the property and
      // then copies the whole queue every time step.
      wire [DATA_W-1:0] expected /* verilator public_flat_rd */ =
          queue_reg[head%QUEUE_DEPTH] & mask;

      // Clear the bytes past the row on the last beat of a row
      always @(*) begin
        for (byte_index = 0; byte_index < DATA_W / 8; byte_index = byte_index + 1) begin
          mask[byte_index*8+:8] = (!rd_stream_eol[c] || tail_bytes_reg == 5'd0 ||
                                   byte_index < tail_bytes_reg) ? 8'hff : 8'h00;
        end
      end

      always @(posedge clk) begin
        if (start) tail_bytes_reg <= cmd_row_bytes[4:0];
      end

      // Queue the beats the stream owes
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          head         <= 0;
          tail         <= 0;
          spad_out     <= 0;
          spad_ret_reg <= 1'b0;
        end else begin
          if (axi_push || spad_push) begin
            queue_reg[tail%QUEUE_DEPTH] <= axi_push ? beat_data_reg : spad_data_reg;
            tail <= tail + 1;
          end
          if (fire) head <= head + 1;
          spad_out <= spad_out + (spad_fire ? 1 : 0) - (spad_ret ? 1 : 0);
          spad_ret_reg <= spad_ret;
        end
        if (spad_ret) spad_data_reg <= m_spad_rd_data[c*DATA_W+:DATA_W];
      end

      a_route_one_source :
      assert property (@(posedge clk) disable iff (!rst_n) !(axi_push && spad_push));
      a_route_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          fire |-> queued && rd_stream_data[c*DATA_W+:DATA_W] == expected);
    end
  endgenerate

endmodule

bind rtm_dma rtm_dma_path_sva #(
    .SPAD_EN(SPAD_EN)
) u_dma_path_sva (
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
    .abort          (abort),
    .clear          (clear),
    .drained        (drained),
    .halt           (halt),
    .m_rd_valid     (m_rd_valid),
    .s_wr_ready     (s_wr_ready),
    .rd_stream_valid(rd_stream_valid),
    .rd_stream_ready(rd_stream_ready),
    .rd_stream_data (rd_stream_data),
    .rd_stream_eol  (rd_stream_eol),
    .m_spad_rd_valid(m_spad_rd_valid),
    .m_spad_rd_ready(m_spad_rd_ready),
    .m_spad_rd_resp (m_spad_rd_resp),
    .m_spad_rd_data (m_spad_rd_data),
    .m_spad_wr_valid(m_spad_wr_valid),
    .m_spad_wr_addr (m_spad_wr_addr),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_bid      (m_axi_bid),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rdata    (m_axi_rdata),
    .m_axi_rresp    (m_axi_rresp),
    .m_axi_rlast    (m_axi_rlast),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready)
);
