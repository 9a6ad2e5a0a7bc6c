// AXI4 DMA engine, six read and five write channels

module rtm_dma #(
    parameter integer CHAINS        = 1,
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
    output wire [10:0] ch_busy,

    // Control and status
    // Port name is fixed by the top level
    /* verilator lint_off SYMRSVDWORD */
    input  wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire        clear,
    input  wire        count_clear,
    input  wire        copy,
    input  wire        id_context,
    output wire        drained,
    output wire        err_valid,
    output wire [ 3:0] err_channel,
    output wire [31:0] err_addr,
    output wire [ 1:0] err_resp,
    output wire [ 1:0] stray_pulse,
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
    input  wire [   4:0] s_wr_valid,
    output wire [   4:0] s_wr_ready,
    input  wire [1279:0] s_wr_data,
    // Write rows are counted from the command, the bound checker tests the flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   4:0] s_wr_eol,
    input  wire [   4:0] s_wr_eof,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scratchpad reads
    output wire [      5:0] m_spad_rd_valid,
    input  wire [      5:0] m_spad_rd_ready,
    output wire [ 6*14-1:0] m_spad_rd_addr,
    input  wire [      5:0] m_spad_rd_resp,
    input  wire [6*256-1:0] m_spad_rd_data,

    // Scratchpad writes
    output wire [      4:0] m_spad_wr_valid,
    input  wire [      4:0] m_spad_wr_ready,
    output wire [ 5*14-1:0] m_spad_wr_addr,
    output wire [5*256-1:0] m_spad_wr_data,

    // AXI4 write address
    output wire [ 4:0] m_axi_awid,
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
    input  wire [4:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,

    // AXI4 read address
    output wire [ 4:0] m_axi_arid,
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
    input  wire [  4:0] m_axi_rid,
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
  localparam integer NUM_RD = RTM_NUM_RD;
  localparam integer NUM_WR = RTM_NUM_WR;
  localparam integer LEN_W = 4;
  localparam integer DIM_W = RTM_DIM_W;
  localparam integer BEATS_W = RTM_ROWB_W - 4;
  localparam integer RD_OUT_W = $clog2(MAX_RD_OUT + 1);
  localparam integer WR_OUT_W = $clog2(MAX_WR_OUT + 1);
  localparam integer CACHE_W = 4;
  localparam integer PROT_W = 3;
  localparam integer BYTES_W = 6;
  localparam integer SPAD_ADDR_W = RTM_SPAD_ADDR_W;

  // Deeper du and G FIFOs for the two-chain build, sized so that the bursts in flight cover
  // the read latency of the memory at the rate of a two-pixel SOLVE pass
  localparam integer RD4_FIFO_DEPTH = (CHAINS > 1) ? 80 : RD_FIFO_DEPTH;
  localparam integer RD5_FIFO_DEPTH = (CHAINS > 1) ? 128 : RD_FIFO_DEPTH;

  // Status and outstanding bursts
  reg                       copy_reg;
  reg                       context_reg;
  wire                      halt;
  wire [      RD_OUT_W-1:0] rd_out;
  wire [      WR_OUT_W-1:0] wr_out;
  wire [        DATA_W-1:0] r_data;
  wire                      ar_push;
  wire                      aw_push;
  wire                      wq_ready;
  wire                      wq_valid;

  // Read channel wiring
  wire [        NUM_RD-1:0] rd_start;
  wire [        NUM_RD-1:0] rd_issue_req;
  wire [        NUM_RD-1:0] rd_issue_take;
  wire [        NUM_RD-1:0] rd_ret_take;
  wire [        NUM_RD-1:0] rd_push;
  wire [        NUM_RD-1:0] rd_busy;
  wire [ NUM_RD*ADDR_W-1:0] rd_issue_addr;
  wire [  NUM_RD*LEN_W-1:0] rd_issue_len;
  wire [ NUM_RD*ADDR_W-1:0] rd_ret_addr;

  // Read streams ahead of the copy steering
  wire [        NUM_RD-1:0] rd_stream_valid;
  wire [        NUM_RD-1:0] rd_stream_ready;
  wire [ NUM_RD*DATA_W-1:0] rd_stream_data;
  wire [        NUM_RD-1:0] rd_stream_eol;
  wire [        NUM_RD-1:0] rd_stream_eof;

  // Write channel wiring
  wire [        NUM_WR-1:0] wr_start;
  wire [        NUM_WR-1:0] wr_issue_req;
  wire [        NUM_WR-1:0] wr_issue_take;
  wire [        NUM_WR-1:0] wr_issue_row_end;
  wire [        NUM_WR-1:0] wr_ret_take;
  wire [        NUM_WR-1:0] wr_w_valid;
  wire [        NUM_WR-1:0] wr_w_pop;
  wire [        NUM_WR-1:0] wr_busy;
  wire [ NUM_WR*ADDR_W-1:0] wr_issue_addr;
  wire [  NUM_WR*LEN_W-1:0] wr_issue_len;
  wire [ NUM_WR*ADDR_W-1:0] wr_ret_addr;
  wire [ NUM_WR*DATA_W-1:0] wr_w_data;
  wire [ NUM_WR*STRB_W-1:0] wr_tail_strb;
  wire [NUM_WR*BYTES_W-1:0] wr_tail_bytes;

  // Write streams behind the copy steering
  wire [        NUM_WR-1:0] wr_in_valid;
  wire [        NUM_WR-1:0] wr_in_ready;
  wire [ NUM_WR*DATA_W-1:0] wr_in_data;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        NUM_WR-1:0] wr_in_eol;
  wire [        NUM_WR-1:0] wr_in_eof;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        NUM_RD-1:0] rd_ret_valid;
  wire [        NUM_RD-1:0] rd_push_ready;
  wire [        NUM_RD-1:0] rd_pop;
  wire [NUM_RD*BEATS_W-1:0] rd_row_beats;
  wire [  NUM_RD*DIM_W-1:0] rd_rows;
  wire [        NUM_WR-1:0] wr_ret_valid;
  wire [        NUM_WR-1:0] wr_push;
  wire [        NUM_WR-1:0] wr_push_ready;
  wire [NUM_WR*BEATS_W-1:0] wr_row_beats;
  wire [  NUM_WR*DIM_W-1:0] wr_rows;
  /* verilator lint_on UNUSEDSIGNAL */

  // Scratchpad wiring
  wire [        NUM_RD-1:0] rd_spad_pending;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        NUM_RD-1:0] rd_spad_push;
  wire [        NUM_RD-1:0] rd_spad_mode;
  wire [        NUM_WR-1:0] wr_spad_mode;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode commands. Without the scratchpad a command with target 1 is dropped and flagged by
  // the checker.
  wire                      cmd_take = cmd_valid & (~cmd_target | (SPAD_EN != 0));
  wire                      aw_fire = m_axi_awvalid & m_axi_awready;

  // RD0 to RD3 feed the pyramid and the warp unit, whose ready logic is deep, so their streams
  // leave through a register slice. This adds one cycle of latency to each of them.
  // The layout build places the channels as hard blocks laid out with their
  // defaults, which take no parameters, and puts the slices beside the blocks.
`ifdef RTM_DMA_CHAN_BLOCK
  localparam integer BLOCK_SLICE = 1;
`define RTM_DMA_RD_PARAMS
`define RTM_DMA_WR_PARAMS
`else
  localparam integer BLOCK_SLICE = 0;
`define RTM_DMA_RD_PARAMS #(.FIFO_DEPTH(FIFO_DEPTH), .SPAD_EN(SPAD_EN), .OUT_REG((c <= RTM_CH_RD3) ? 1 : 0))
`define RTM_DMA_WR_PARAMS #(.FIFO_DEPTH(WR_FIFO_DEPTH), .SPAD_EN(SPAD_EN))
`endif
  genvar c;
  generate
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_rd
      localparam integer FIFO_DEPTH = (c == RTM_CH_RD5) ? RD5_FIFO_DEPTH :
          (c == RTM_CH_RD4) ? RD4_FIFO_DEPTH : RD_FIFO_DEPTH;

      wire              chan_valid;
      wire              chan_ready;
      wire [DATA_W-1:0] chan_data;
      wire              chan_eol;
      wire              chan_eof;
      wire              chan_busy;

      assign rd_start[c] = cmd_take && (cmd_channel == c) && !rd_busy[c];

      rtm_dma_rd_chan `RTM_DMA_RD_PARAMS u_chan (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (clear),
          .halt        (halt),
          .start       (rd_start[c]),
          .target      (cmd_target),
          .base        (cmd_base),
          .row_bytes   (cmd_row_bytes),
          .rows        (cmd_rows),
          .stride      (cmd_stride),
          .issue_req   (rd_issue_req[c]),
          .issue_addr  (rd_issue_addr[c*ADDR_W+:ADDR_W]),
          .issue_len   (rd_issue_len[c*LEN_W+:LEN_W]),
          .issue_take  (rd_issue_take[c]),
          .ret_take    (rd_ret_take[c]),
          .ret_valid   (rd_ret_valid[c]),
          .ret_addr    (rd_ret_addr[c*ADDR_W+:ADDR_W]),
          .push        (rd_push[c]),
          .push_data   (r_data),
          .push_ready  (rd_push_ready[c]),
          .spad_valid  (m_spad_rd_valid[c]),
          .spad_ready  (m_spad_rd_ready[c]),
          .spad_addr   (m_spad_rd_addr[c*SPAD_ADDR_W+:SPAD_ADDR_W]),
          .spad_resp   (m_spad_rd_resp[c]),
          .spad_data   (m_spad_rd_data[c*DATA_W+:DATA_W]),
          .spad_push   (rd_spad_push[c]),
          .spad_pending(rd_spad_pending[c]),
          .spad_mode   (rd_spad_mode[c]),
          .m_valid     (chan_valid),
          .m_ready     (chan_ready),
          .m_data      (chan_data),
          .m_eol       (chan_eol),
          .m_eof       (chan_eof),
          .pop         (rd_pop[c]),
          .busy        (chan_busy),
          .row_beats   (rd_row_beats[c*BEATS_W+:BEATS_W]),
          .frame_rows  (rd_rows[c*DIM_W+:DIM_W])
      );

      if ((BLOCK_SLICE != 0) && (c <= RTM_CH_RD3)) begin : g_out_reg
        rtm_dma_slice #(
            .DATA_W(DATA_W + 2)
        ) u_out (
            .clk    (clk),
            .rst_n  (rst_n),
            .clear  (clear),
            .s_valid(chan_valid),
            .s_ready(chan_ready),
            .s_data ({chan_data, chan_eol, chan_eof}),
            .m_valid(rd_stream_valid[c]),
            .m_ready(rd_stream_ready[c]),
            .m_data ({rd_stream_data[c*DATA_W+:DATA_W], rd_stream_eol[c], rd_stream_eof[c]})
        );

        // The block goes idle once its last beat enters the slice, so keep the channel busy
        // until the consumer takes that beat, as the channel with its own slice does.
        assign rd_busy[c] = chan_busy | rd_stream_valid[c];
      end else begin : g_out_wire
        assign rd_stream_valid[c]               = chan_valid;
        assign chan_ready                       = rd_stream_ready[c];
        assign rd_stream_data[c*DATA_W+:DATA_W] = chan_data;
        assign rd_stream_eol[c]                 = chan_eol;
        assign rd_stream_eof[c]                 = chan_eof;
        assign rd_busy[c]                       = chan_busy;
      end
    end

    for (c = 0; c < NUM_WR; c = c + 1) begin : g_wr
      assign wr_start[c] = cmd_take && (cmd_channel == RTM_CH_WR0 + c) && !wr_busy[c];

      rtm_dma_wr_chan `RTM_DMA_WR_PARAMS u_chan (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (clear),
          .halt         (halt),
          .start        (wr_start[c]),
          .target       (cmd_target),
          .base         (cmd_base),
          .row_bytes    (cmd_row_bytes),
          .rows         (cmd_rows),
          .stride       (cmd_stride),
          .issue_req    (wr_issue_req[c]),
          .issue_addr   (wr_issue_addr[c*ADDR_W+:ADDR_W]),
          .issue_len    (wr_issue_len[c*LEN_W+:LEN_W]),
          .issue_row_end(wr_issue_row_end[c]),
          .issue_take   (wr_issue_take[c]),
          .ret_take     (wr_ret_take[c]),
          .ret_valid    (wr_ret_valid[c]),
          .ret_addr     (wr_ret_addr[c*ADDR_W+:ADDR_W]),
          .s_valid      (wr_in_valid[c]),
          .s_ready      (wr_in_ready[c]),
          .s_data       (wr_in_data[c*DATA_W+:DATA_W]),
          .w_valid      (wr_w_valid[c]),
          .w_data       (wr_w_data[c*DATA_W+:DATA_W]),
          .w_pop        (wr_w_pop[c]),
          .tail_strb    (wr_tail_strb[c*STRB_W+:STRB_W]),
          .tail_bytes   (wr_tail_bytes[c*BYTES_W+:BYTES_W]),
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
    end

    // Steer RD5 into WR0 and RD4 into WR1 while copy is set. A register slice sits between the
    // two channels, because in the layout build both are hard blocks and the ready of one would
    // otherwise run through the parent into the FIFO of the other in one cycle.
    for (c = 0; c < 2; c = c + 1) begin : g_copy
      localparam integer SOURCE = {28'd0, (c == 0) ? RTM_COPY_BLOCK_RD : RTM_COPY_FLOW_RD};
      localparam integer TARGET = {28'd0, (c == 0) ? RTM_COPY_BLOCK_WR : RTM_COPY_FLOW_WR} -
          {28'd0, RTM_CH_WR0};

      wire              in_ready;
      wire              out_valid;
      wire [DATA_W-1:0] out_data;
      wire              out_eol;
      wire              out_eof;

      rtm_dma_skid #(
          .DATA_W(DATA_W + 2)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n & ~clear),
          .s_valid(copy_reg & rd_stream_valid[SOURCE]),
          .s_ready(in_ready),
          .s_data({
            rd_stream_data[SOURCE*DATA_W+:DATA_W], rd_stream_eol[SOURCE], rd_stream_eof[SOURCE]
          }),
          .m_valid(out_valid),
          .m_ready(wr_in_ready[TARGET]),
          .m_data({out_data, out_eol, out_eof})
      );

      assign rd_stream_ready[SOURCE] = copy_reg ? in_ready : m_rd_ready[SOURCE];
      assign m_rd_valid[SOURCE] = rd_stream_valid[SOURCE] & ~copy_reg;
      assign wr_in_valid[TARGET] = copy_reg ? out_valid : s_wr_valid[TARGET];
      assign wr_in_data[TARGET*DATA_W+:DATA_W] = copy_reg ? out_data : s_wr_data[TARGET*DATA_W+:DATA_W];
      assign s_wr_ready[TARGET] = wr_in_ready[TARGET] & ~copy_reg;
      assign wr_in_eol[TARGET] = copy_reg ? out_eol : s_wr_eol[TARGET];
      assign wr_in_eof[TARGET] = copy_reg ? out_eof : s_wr_eof[TARGET];
    end

    // Connect the other streams straight
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_rd_port
      if ((c != RTM_COPY_BLOCK_RD) && (c != RTM_COPY_FLOW_RD)) begin : g_straight
        assign m_rd_valid[c]      = rd_stream_valid[c];
        assign rd_stream_ready[c] = m_rd_ready[c];
      end
    end

    for (c = 0; c < NUM_WR; c = c + 1) begin : g_wr_port
      if ((RTM_CH_WR0 + c != RTM_COPY_BLOCK_WR) && (RTM_CH_WR0 + c != RTM_COPY_FLOW_WR)) begin : g_straight
        assign wr_in_valid[c]               = s_wr_valid[c];
        assign wr_in_data[c*DATA_W+:DATA_W] = s_wr_data[c*DATA_W+:DATA_W];
        assign s_wr_ready[c]                = wr_in_ready[c];
        assign wr_in_eol[c]                 = s_wr_eol[c];
        assign wr_in_eof[c]                 = s_wr_eof[c];
      end
    end
  endgenerate
`undef RTM_DMA_RD_PARAMS
`undef RTM_DMA_WR_PARAMS

  assign m_rd_data = rd_stream_data;
  assign m_rd_eol  = rd_stream_eol;
  assign m_rd_eof  = rd_stream_eof;

  // Register the copy select and the ID context. The sequencer changes both only while the
  // channels they steer or tag are idle, so the cycle of delay reaches no beat and no burst.
  // A change of context with a burst outstanding would turn its responses into strays.
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_reg    <= 1'b0;
      context_reg <= 1'b0;
    end else begin
      copy_reg    <= copy;
      context_reg <= id_context;
    end
  end

  assign ch_busy = {wr_busy, rd_busy};
  assign m_spad_wr_data = wr_w_data;

  // Arbitrate AR among read channels
  rtm_dma_addr #(
      .CHANNELS(NUM_RD),
      .ID_BASE (RTM_CH_RD0),
      .ADDR_W  (ADDR_W),
      .LEN_W   (LEN_W)
  ) u_ar (
      .clk       (clk),
      .rst_n     (rst_n),
      .allow     (~halt && (rd_out < MAX_RD_OUT[RD_OUT_W-1:0])),
      .room      (1'b1),
      .req       (rd_issue_req),
      .addr      (rd_issue_addr),
      .len       (rd_issue_len),
      .cache     (cfg_attr[RTM_ATTR_ARCACHE_LSB+:CACHE_W]),
      .prot      (cfg_attr[RTM_ATTR_ARPROT_LSB+:PROT_W]),
      .id_context(context_reg),
      .take      (rd_issue_take),
      .push      (ar_push),
      .m_id      (m_axi_arid),
      .m_addr    (m_axi_araddr),
      .m_len     (m_axi_arlen),
      .m_size    (m_axi_arsize),
      .m_burst   (m_axi_arburst),
      .m_lock    (m_axi_arlock),
      .m_cache   (m_axi_arcache),
      .m_prot    (m_axi_arprot),
      .m_qos     (m_axi_arqos),
      .m_valid   (m_axi_arvalid),
      .m_ready   (m_axi_arready)
  );

  // Arbitrate AW among write channels, with room in the W queue
  rtm_dma_addr #(
      .CHANNELS(NUM_WR),
      .ID_BASE (RTM_CH_WR0),
      .ADDR_W  (ADDR_W),
      .LEN_W   (LEN_W)
  ) u_aw (
      .clk       (clk),
      .rst_n     (rst_n),
      .allow     (~halt && (wr_out < MAX_WR_OUT[WR_OUT_W-1:0])),
      .room      (wq_ready),
      .req       (wr_issue_req),
      .addr      (wr_issue_addr),
      .len       (wr_issue_len),
      .cache     (cfg_attr[RTM_ATTR_AWCACHE_LSB+:CACHE_W]),
      .prot      (cfg_attr[RTM_ATTR_AWPROT_LSB+:PROT_W]),
      .id_context(context_reg),
      .take      (wr_issue_take),
      .push      (aw_push),
      .m_id      (m_axi_awid),
      .m_addr    (m_axi_awaddr),
      .m_len     (m_axi_awlen),
      .m_size    (m_axi_awsize),
      .m_burst   (m_axi_awburst),
      .m_lock    (m_axi_awlock),
      .m_cache   (m_axi_awcache),
      .m_prot    (m_axi_awprot),
      .m_qos     (m_axi_awqos),
      .m_valid   (m_axi_awvalid),
      .m_ready   (m_axi_awready)
  );

  // Send W beats in AW order
  rtm_dma_wdata #(
      .CHANNELS(NUM_WR),
      .MAX_OUT (MAX_WR_OUT),
      .DATA_W  (DATA_W),
      .LEN_W   (LEN_W)
  ) u_w (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(count_clear),
      .push       (aw_push),
      .ready      (wq_ready),
      .issue_take (wr_issue_take),
      .len        (wr_issue_len),
      .row_end    (wr_issue_row_end),
      .accepted   (aw_fire),
      .queued     (wq_valid),
      .valid      (wr_w_valid),
      .data       (wr_w_data),
      .tail_strb  (wr_tail_strb),
      .tail_bytes (wr_tail_bytes),
      .pop        (wr_w_pop),
      .bytes      (wr_bytes),
      .m_data     (m_axi_wdata),
      .m_strb     (m_axi_wstrb),
      .m_last     (m_axi_wlast),
      .m_valid    (m_axi_wvalid),
      .m_ready    (m_axi_wready)
  );

  // Match R and B to outstanding bursts and record the first error
  rtm_dma_resp #(
      .NUM_RD    (NUM_RD),
      .NUM_WR    (NUM_WR),
      .MAX_RD_OUT(MAX_RD_OUT),
      .MAX_WR_OUT(MAX_WR_OUT),
      .ADDR_W    (ADDR_W),
      .DATA_W    (DATA_W)
  ) u_resp (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .clear        (clear),
      .count_clear  (count_clear),
      .id_context   (context_reg),
      .halt         (halt),
      .err_valid    (err_valid),
      .err_channel  (err_channel),
      .err_addr     (err_addr),
      .err_resp     (err_resp),
      .stray_pulse  (stray_pulse),
      .rd_bytes     (rd_bytes),
      .ar_push      (ar_push),
      .aw_push      (aw_push),
      .rd_out       (rd_out),
      .wr_out       (wr_out),
      .rd_ret_addr  (rd_ret_addr),
      .wr_ret_addr  (wr_ret_addr),
      .rd_push      (rd_push),
      .r_data       (r_data),
      .rd_ret_take  (rd_ret_take),
      .wr_ret_take  (wr_ret_take),
      .aw_channel   (m_axi_awid[RTM_CH_W-1:0]),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .ar_channel   (m_axi_arid[RTM_CH_W-1:0]),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  assign drained = (rd_out == {RD_OUT_W{1'b0}}) && (wr_out == {WR_OUT_W{1'b0}}) &&
      !wq_valid && (rd_spad_pending == {NUM_RD{1'b0}});

endmodule
