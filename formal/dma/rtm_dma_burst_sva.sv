// DMA burst walk and read limit checker

module rtm_dma_burst_sva #(
    parameter integer SPAD_EN    = 1,
    parameter integer MAX_RD_OUT = 16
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

    // The context bit of the ID is checked by the protocol checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 4:0] m_axi_awid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] m_axi_awaddr,
    input wire [ 7:0] m_axi_awlen,
    input wire        m_axi_awvalid,
    input wire        m_axi_awready,
    input wire [31:0] m_axi_wstrb,
    input wire        m_axi_wlast,
    input wire        m_axi_wvalid,
    input wire        m_axi_wready,
    // Only the error bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        m_axi_bvalid,
    input wire        m_axi_bready,
    input wire [ 4:0] m_axi_arid,
    input wire [31:0] m_axi_araddr,
    input wire [ 7:0] m_axi_arlen,
    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 4:0] m_axi_rid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        m_axi_rlast,
    input wire        m_axi_rvalid,
    input wire        m_axi_rready
);

  localparam integer NUM_RD = 6;
  localparam integer NUM_CH = 11;
  localparam [3:0] CH_WR0 = 4'd6;
  localparam [3:0] CH_WR4 = 4'd10;
  localparam integer BURST_BEATS = 16;
  localparam integer PAGE_BEATS = 128;
  localparam integer AW_QUEUE_D = 64;
  localparam integer IDS = 32;

  // Beats of the next burst of a row, cut at 16, at the row end and at 4 KiB
  function automatic integer burst_beats(input [6:0] page_beat, input integer beats_left);
    integer page_left;
    page_left = PAGE_BEATS - integer'(page_beat);
    burst_beats = beats_left;
    if (burst_beats > BURST_BEATS) burst_beats = BURST_BEATS;
    if (burst_beats > page_left) burst_beats = page_left;
  endfunction

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // Read bursts outstanding, stray responses left out
  integer rd_id_out[0:IDS-1];
  integer rd_out;
  integer id;

  wire r_done = r_fire && m_axi_rlast && rd_id_out[m_axi_rid] > 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 0; id < IDS; id = id + 1) rd_id_out[id] <= 0;
      rd_out <= 0;
    end else begin
      for (id = 0; id < IDS; id = id + 1) begin
        rd_id_out[id] <= rd_id_out[id] + ((ar_fire && {27'd0, m_axi_arid} == id) ? 1 : 0) -
            ((r_done && {27'd0, m_axi_rid} == id) ? 1 : 0);
      end
      rd_out <= rd_out + (ar_fire ? 1 : 0) - (r_done ? 1 : 0);
    end
  end

  // Hold the next AR while the limit is reached
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_out >= MAX_RD_OUT && !r_done |-> !m_axi_arvalid);

  // Read bursts carry a read channel's number in their ID and write bursts a write channel's
  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> integer'(m_axi_arid[3:0]) < NUM_RD);
  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid[3:0] >= CH_WR0 && m_axi_awid[3:0] <= CH_WR4);

  // Transfers may stop short after an abort or an error response
  reg stopped_reg;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      stopped_reg <= 1'b0;
    end else if (abort || (r_fire && m_axi_rresp[1]) || (b_fire && m_axi_bresp[1])) begin
      stopped_reg <= 1'b1;
    end
  end

  // Channels of the accepted AW bursts, whose W beats follow in that order
  reg     [3:0] aw_queue[0:AW_QUEUE_D-1];
  integer       aw_head;
  integer       aw_held;

  wire          w_known = aw_held > 0;
  wire    [3:0] w_channel = aw_queue[aw_head];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head <= 0;
      aw_held <= 0;
    end else begin
      if (aw_fire) aw_queue[(aw_head+aw_held)%AW_QUEUE_D] <= m_axi_awid[3:0];
      if (w_fire && m_axi_wlast && w_known) aw_head <= (aw_head + 1) % AW_QUEUE_D;
      aw_held <= aw_held + (aw_fire ? 1 : 0) - ((w_fire && m_axi_wlast && w_known) ? 1 : 0);
    end
  end

  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_walk
      reg     [31:0] row_reg;
      reg     [31:0] stride_reg;
      integer        beats;
      integer        done;
      integer        rows_left;
      reg            started_reg;

      wire start = rst_n && cmd_valid && cmd_channel == c && !ch_busy[c] &&
          (!cmd_target || SPAD_EN != 0);
      wire is_read = c < NUM_RD;
      wire here = is_read ? m_axi_arvalid && m_axi_arid[3:0] == c :
          m_axi_awvalid && m_axi_awid[3:0] == c;
      wire fire = here && (is_read ? m_axi_arready : m_axi_awready);
      wire [31:0] addr = is_read ? m_axi_araddr : m_axi_awaddr;
      wire [7:0] len = is_read ? m_axi_arlen : m_axi_awlen;
      wire [31:0] expected_addr = row_reg + 32'(done * 32);
      integer expected_beats;

      always @(*) expected_beats = burst_beats(expected_addr[11:5], beats - done);

      // Walk the rows of the command, one burst at each handshake
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          rows_left   <= 0;
          started_reg <= 1'b0;
        end else if (start) begin
          row_reg     <= cmd_base;
          stride_reg  <= cmd_stride;
          beats       <= (integer'(cmd_row_bytes) + 31) / 32;
          done        <= 0;
          rows_left   <= cmd_target ? 0 : integer'(cmd_rows);
          started_reg <= !cmd_target;
        end else if (fire && rows_left > 0) begin
          if (done + expected_beats == beats) begin
            row_reg   <= row_reg + stride_reg;
            done      <= 0;
            rows_left <= rows_left - 1;
          end else begin
            done <= done + expected_beats;
          end
        end
      end

      a_walk :
      assert property (@(posedge clk) disable iff (!rst_n)
          here |-> rows_left > 0 && addr == expected_addr && integer'(len) + 1 == expected_beats);
      a_page :
      assert property (@(posedge clk) disable iff (!rst_n)
          here |-> integer'(addr[11:5]) + integer'(len) < PAGE_BEATS);
      // Count the W beats of the command in row order
      if (c >= NUM_RD) begin : g_strb
        integer     w_col;
        reg  [ 4:0] tail_bytes_reg;
        wire        w_here = m_axi_wvalid && w_known && w_channel == c;
        wire        w_eol = w_col == beats - 1;
        wire [31:0] strb = (w_eol && tail_bytes_reg != 5'd0) ?
            ~(32'hffff_ffff << tail_bytes_reg) : 32'hffff_ffff;

        always @(posedge clk) begin
          if (start) begin
            w_col          <= 0;
            tail_bytes_reg <= cmd_row_bytes[4:0];
          end else if (w_fire && w_here) begin
            w_col <= w_eol ? 0 : w_col + 1;
          end
        end

        a_w_strb :
        assert property (@(posedge clk) disable iff (!rst_n)
            w_here && !stopped_reg |-> m_axi_wstrb == strb);
      end

      a_idle_walked :
      assert property (@(posedge clk) disable iff (!rst_n)
          started_reg && !ch_busy[c] && !stopped_reg |-> rows_left == 0);
    end
  endgenerate

endmodule

bind rtm_dma rtm_dma_burst_sva #(
    .SPAD_EN   (SPAD_EN),
    .MAX_RD_OUT(MAX_RD_OUT)
) u_dma_burst_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (cmd_valid),
    .cmd_channel  (cmd_channel),
    .cmd_base     (cmd_base),
    .cmd_row_bytes(cmd_row_bytes),
    .cmd_rows     (cmd_rows),
    .cmd_stride   (cmd_stride),
    .cmd_target   (cmd_target),
    .ch_busy      (ch_busy),
    .abort        (abort),
    .clear        (clear),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
