// Rotuma-OFA top level

module rtm_top #(
    parameter integer CHAINS  = 2,
    parameter integer STAGES  = 32,
    parameter integer LINE_W  = 960,
    parameter integer CHAIN_W = 512,
    parameter integer SPAD_EN = 1,
    parameter integer SPAD_KIB = 512,
    parameter integer POST_EN = 1,
    parameter integer TRI_EN  = 1
) (
    input wire clk,
    input wire rst_n,

    // APB4 completer
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // AXI4 manager, write address
    output wire [  4:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire [  3:0] m_axi_awqos,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    // write data
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    // write response
    input  wire [  4:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    // read address
    output wire [  4:0] m_axi_arid,
    output wire [ 31:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire [  3:0] m_axi_arqos,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    // read data
    input  wire [  4:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    output wire [1:0] irq
);

  // Only the widths of the wiring are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = RTM_AXI_DATA_W;

  localparam integer NUM_CTX = RTM_NUM_CTX;

  // Two chains take two du and G pixels a transfer from memory
  localparam integer PAIR = (CHAINS == 2) ? 1 : 0;
  localparam integer PAIR_FLOW_W = (PAIR + 1) * RTM_PIX_FLOW_W;
  localparam integer PAIR_GRAD_W = (PAIR + 1) * RTM_PIX_GRAD_W;

  // Queues between registers and sequencer, one of each per context
  wire [               NUM_CTX-1:0] desc_valid;
  wire [               NUM_CTX-1:0] desc_ready;
  wire [    NUM_CTX*RTM_DESC_W-1:0] desc_data;
  wire [                       7:0] desc_count;
  wire [               NUM_CTX-1:0] cmpl_valid;
  wire [               NUM_CTX-1:0] cmpl_ready;
  wire [    NUM_CTX*RTM_CMPL_W-1:0] cmpl_data;

  // Commands and status per context, and the scheduler's global state
  wire [               NUM_CTX-1:0] abort_cmd;
  wire [               NUM_CTX-1:0] err_clear_cmd;
  wire [                       1:0] sched_mode;
  wire [               NUM_CTX-1:0] seq_busy;
  wire [               NUM_CTX-1:0] seq_halted;
  wire [               NUM_CTX-1:0] seq_aborting;
  wire [               NUM_CTX-1:0] seq_preempted;
  wire [               NUM_CTX-1:0] seq_saved;
  wire [               NUM_CTX-1:0] seq_drained;
  wire                              seq_gdrained;
  wire                              seq_running;
  wire                              seq_run_ctx;
  wire [                       1:0] seq_mode;
  wire [               NUM_CTX-1:0] seq_err_valid;
  wire [             NUM_CTX*8-1:0] seq_err_code;
  wire [      NUM_CTX*RTM_CH_W-1:0] seq_err_channel;
  wire [             NUM_CTX*2-1:0] seq_err_resp;
  wire [NUM_CTX*RTM_AXI_ADDR_W-1:0] seq_err_addr;

  // DMA programming and status
  wire                       ch_cmd_valid;
  wire [       RTM_CH_W-1:0] ch_cmd_channel;
  wire [ RTM_AXI_ADDR_W-1:0] ch_cmd_base;
  wire [     RTM_ROWB_W-1:0] ch_cmd_row_bytes;
  wire [      RTM_DIM_W-1:0] ch_cmd_rows;
  wire [ RTM_AXI_ADDR_W-1:0] ch_cmd_stride;
  wire                       ch_cmd_target;
  wire [     RTM_NUM_CH-1:0] ch_busy;
  wire                       dma_abort;
  wire                       dma_clear;
  wire                       dma_count_clear;
  wire                       dma_copy;
  wire                       dma_drained;
  wire                       dma_err_valid;
  wire [       RTM_CH_W-1:0] dma_err_channel;
  wire [ RTM_AXI_ADDR_W-1:0] dma_err_addr;
  wire [                1:0] dma_err_resp;
  wire [        NUM_CTX-1:0] dma_stray;
  wire [               31:0] dma_rd_bytes;
  wire [               31:0] dma_wr_bytes;
  wire [               15:0] dma_attr;

  // Scratchpad requests and read data. Builds without the scratchpad leave
  // the requests unread, because the sequencer never aims a channel there.
  localparam integer SPAD_AW = RTM_SPAD_ADDR_W;
  wire [     RTM_NUM_RD-1:0] spad_rd_ready;
  wire [     RTM_NUM_RD-1:0] spad_rd_resp;
  wire [RTM_NUM_RD*BEAT_W-1:0] spad_rd_data;
  wire [     RTM_NUM_WR-1:0] spad_wr_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     RTM_NUM_RD-1:0] spad_rd_valid;
  wire [RTM_NUM_RD*SPAD_AW-1:0] spad_rd_addr;
  wire [     RTM_NUM_WR-1:0] spad_wr_valid;
  wire [RTM_NUM_WR*SPAD_AW-1:0] spad_wr_addr;
  wire [RTM_NUM_WR*BEAT_W-1:0] spad_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pass control
  wire [    RTM_PCFG_W-1:0] pcfg;
  wire                       pass_start;
  wire                       dp_clear;
  wire                       route_rd0_pyr;
  wire                       route_g_mem;
  wire [     RTM_ACC_W-1:0] iter_acc_sum;
  wire                       iter_acc_valid;
  wire [               31:0] warp_clamped;

  // DMA read streams (beats)
  wire [     RTM_NUM_RD-1:0] rd_valid;
  wire [     RTM_NUM_RD-1:0] rd_ready;
  wire [RTM_NUM_RD*BEAT_W-1:0] rd_data;
  wire [     RTM_NUM_RD-1:0] rd_eol;
  wire [     RTM_NUM_RD-1:0] rd_eof;

  // DMA write streams (beats)
  wire [     RTM_NUM_WR-1:0] wr_valid;
  wire [     RTM_NUM_WR-1:0] wr_ready;
  wire [RTM_NUM_WR*BEAT_W-1:0] wr_data;
  wire [     RTM_NUM_WR-1:0] wr_eol;
  wire [     RTM_NUM_WR-1:0] wr_eof;

  // Level-0 luma to the pyramid
  wire                       pyr_in_valid;
  wire                       pyr_in_ready;
  wire [         BEAT_W-1:0] pyr_in_data;
  wire                       pyr_in_eol;
  wire                       pyr_in_eof;

  // Unwarped luma to the warp
  wire                       warp_i0_valid;
  wire                       warp_i0_ready;
  wire [         BEAT_W-1:0] warp_i0_data;
  wire                       warp_i0_eol;
  wire                       warp_i0_eof;

  // Pyramid levels to the output stage
  wire [ RTM_MAX_LEVELS-1:0] lvl_valid;
  wire [ RTM_MAX_LEVELS-1:0] lvl_ready;
  wire [RTM_MAX_LEVELS*BEAT_W-1:0] lvl_data;
  wire [ RTM_MAX_LEVELS-1:0] lvl_eol;
  wire [ RTM_MAX_LEVELS-1:0] lvl_eof;

  // Warp outputs
  wire                       luma_valid;
  wire                       luma_ready;
  wire [    RTM_TUPLE_W-1:0] luma_data;
  wire                       luma_eol;
  wire                       luma_eof;
  wire                       up_valid;
  wire                       up_ready;
  wire [ RTM_PIX_FLOW_W-1:0] up_data;
  wire                       up_eol;
  wire                       up_eof;

  // Gradient records from grad and from memory
  wire                       gcalc_valid;
  wire                       gcalc_ready;
  wire [ RTM_PIX_GRAD_W-1:0] gcalc_data;
  wire                       gcalc_eol;
  wire                       gcalc_eof;
  wire                       gmem_valid;
  wire                       gmem_ready;
  wire [2*RTM_PIX_GRAD_W-1:0] gmem_data;
  wire                       gmem_two;
  wire                       gmem_eol;
  wire                       gmem_eof;
  wire                       grad_valid;
  wire                       grad_ready;
  wire [2*RTM_PIX_GRAD_W:0]  grad_data;
  wire                       grad_eol;
  wire                       grad_eof;

  // Residual flow from memory, two pixels a transfer with two chains
  wire                       du_valid;
  wire                       du_ready;
  wire [2*RTM_PIX_FLOW_W-1:0] du_data;
  wire                       du_two;
  wire                       du_eol;
  wire                       du_eof;

  // Solver output and propagated records
  wire                       rec_valid;
  wire                       rec_ready;
  wire [      RTM_REC_W-1:0] rec_data;
  wire                       rec_eol;
  wire                       rec_eof;
  wire                       rec1_valid;
  wire                       rec1_ready;
  wire [ RTM_PIX_FLOW_W-1:0] rec1_data;
  wire                       rec1_eol;
  wire                       rec1_eof;
  wire                       prec_valid;
  wire                       prec_ready;
  wire [     RTM_PREC_W-1:0] prec_data;
  wire                       prec_eol;
  wire                       prec_eof;

  rtm_csr #(
      .STAGES (STAGES),
      .LINE_W (LINE_W),
      .CHAIN_W(CHAIN_W),
      .CHAINS (CHAINS),
      .SPAD_EN(SPAD_EN),
      .POST_EN(POST_EN),
      .TRI_EN (TRI_EN)
  ) u_csr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_desc_valid (desc_valid),
      .m_desc_ready (desc_ready),
      .m_desc_data  (desc_data),
      .m_desc_count (desc_count),
      .s_cmpl_valid (cmpl_valid),
      .s_cmpl_ready (cmpl_ready),
      .s_cmpl_data  (cmpl_data),
      .abort_cmd    (abort_cmd),
      .err_clear_cmd(err_clear_cmd),
      .sched_mode   (sched_mode),
      .seq_busy     (seq_busy),
      .seq_halted   (seq_halted),
      .seq_aborting (seq_aborting),
      .seq_preempted(seq_preempted),
      .seq_saved    (seq_saved),
      .seq_drained  (seq_drained),
      .seq_gdrained (seq_gdrained),
      .seq_running  (seq_running),
      .seq_run_ctx  (seq_run_ctx),
      .seq_mode     (seq_mode),
      .err_valid    (seq_err_valid),
      .err_code     (seq_err_code),
      .err_channel  (seq_err_channel),
      .err_resp     (seq_err_resp),
      .err_addr     (seq_err_addr),
      .stray_pulse  (dma_stray),
      .irq          (irq)
  );

  rtm_seq #(
      .CHAINS  (CHAINS),
      .STAGES (STAGES),
      .LINE_W (LINE_W),
      .CHAIN_W(CHAIN_W),
      .SPAD_EN (SPAD_EN),
      .SPAD_KIB(SPAD_KIB),
      .POST_EN (POST_EN),
      .TRI_EN  (TRI_EN)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_desc_valid    (desc_valid),
      .s_desc_ready    (desc_ready),
      .s_desc_data     (desc_data),
      .m_cmpl_valid    (cmpl_valid),
      .m_cmpl_ready    (cmpl_ready),
      .m_cmpl_data     (cmpl_data),
      .desc_count      (desc_count),
      .abort_cmd       (abort_cmd),
      .err_clear_cmd   (err_clear_cmd),
      .sched_mode      (sched_mode),
      .busy            (seq_busy),
      .halted          (seq_halted),
      .aborting        (seq_aborting),
      .preempted       (seq_preempted),
      .saved           (seq_saved),
      .drained         (seq_drained),
      .gdrained        (seq_gdrained),
      .running         (seq_running),
      .run_ctx         (seq_run_ctx),
      .mode            (seq_mode),
      .err_valid       (seq_err_valid),
      .err_code        (seq_err_code),
      .err_channel     (seq_err_channel),
      .err_resp        (seq_err_resp),
      .err_addr        (seq_err_addr),
      .ch_cmd_valid    (ch_cmd_valid),
      .ch_cmd_channel  (ch_cmd_channel),
      .ch_cmd_base     (ch_cmd_base),
      .ch_cmd_row_bytes(ch_cmd_row_bytes),
      .ch_cmd_rows     (ch_cmd_rows),
      .ch_cmd_stride   (ch_cmd_stride),
      .ch_cmd_target   (ch_cmd_target),
      .ch_busy         (ch_busy),
      .dma_abort       (dma_abort),
      .dma_clear       (dma_clear),
      .dma_count_clear (dma_count_clear),
      .dma_copy        (dma_copy),
      .dma_drained     (dma_drained),
      .dma_err_valid   (dma_err_valid),
      .dma_err_channel (dma_err_channel),
      .dma_err_addr    (dma_err_addr),
      .dma_err_resp    (dma_err_resp),
      .dma_rd_bytes    (dma_rd_bytes),
      .dma_wr_bytes    (dma_wr_bytes),
      .dma_attr        (dma_attr),
      .pcfg            (pcfg),
      .pass_start      (pass_start),
      .dp_clear        (dp_clear),
      .route_rd0_pyr   (route_rd0_pyr),
      .route_g_mem     (route_g_mem),
      .iter_acc_sum    (iter_acc_sum),
      .iter_acc_valid  (iter_acc_valid),
      .warp_clamped    (warp_clamped)
  );

  rtm_dma #(
      .CHAINS (CHAINS),
      .SPAD_EN(SPAD_EN)
  ) u_dma (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (ch_cmd_valid),
      .cmd_channel    (ch_cmd_channel),
      .cmd_base       (ch_cmd_base),
      .cmd_row_bytes  (ch_cmd_row_bytes),
      .cmd_rows       (ch_cmd_rows),
      .cmd_stride     (ch_cmd_stride),
      .cmd_target     (ch_cmd_target),
      .ch_busy        (ch_busy),
      .abort          (dma_abort),
      .clear          (dma_clear),
      .count_clear    (dma_count_clear),
      .copy           (dma_copy),
      .id_context     (seq_run_ctx),
      .drained        (dma_drained),
      .err_valid      (dma_err_valid),
      .err_channel    (dma_err_channel),
      .err_addr       (dma_err_addr),
      .err_resp       (dma_err_resp),
      .stray_pulse    (dma_stray),
      .rd_bytes       (dma_rd_bytes),
      .wr_bytes       (dma_wr_bytes),
      .cfg_attr       (dma_attr),
      .m_rd_valid     (rd_valid),
      .m_rd_ready     (rd_ready),
      .m_rd_data      (rd_data),
      .m_rd_eol       (rd_eol),
      .m_rd_eof       (rd_eof),
      .s_wr_valid     (wr_valid),
      .s_wr_ready     (wr_ready),
      .s_wr_data      (wr_data),
      .s_wr_eol       (wr_eol),
      .s_wr_eof       (wr_eof),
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
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_spad_rd_valid(spad_rd_valid),
      .m_spad_rd_ready(spad_rd_ready),
      .m_spad_rd_addr (spad_rd_addr),
      .m_spad_rd_resp (spad_rd_resp),
      .m_spad_rd_data (spad_rd_data),
      .m_spad_wr_valid(spad_wr_valid),
      .m_spad_wr_ready(spad_wr_ready),
      .m_spad_wr_addr (spad_wr_addr),
      .m_spad_wr_data (spad_wr_data)
  );

  // Scratchpad for levels 3 and 4, tied off in builds without it
  generate
    if (SPAD_EN != 0) begin : g_spad
      rtm_spad #(
          .SPAD_KIB(SPAD_KIB)
      ) u_spad (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_rd_valid(spad_rd_valid),
          .s_rd_ready(spad_rd_ready),
          .s_rd_addr (spad_rd_addr),
          .m_rd_resp (spad_rd_resp),
          .m_rd_data (spad_rd_data),
          .s_wr_valid(spad_wr_valid),
          .s_wr_ready(spad_wr_ready),
          .s_wr_addr (spad_wr_addr),
          .s_wr_data (spad_wr_data)
      );
    end else begin : g_no_spad
      assign spad_rd_ready = {RTM_NUM_RD{1'b0}};
      assign spad_rd_resp  = {RTM_NUM_RD{1'b0}};
      assign spad_rd_data  = {(RTM_NUM_RD * BEAT_W) {1'b0}};
      assign spad_wr_ready = {RTM_NUM_WR{1'b0}};
    end
  endgenerate

  // RD0 carries level 0 in PYR and the unwarped frame in SOLVE0
  rtm_stream_demux #(
      .DATA_W(BEAT_W)
  ) u_rd0_demux (
      .sel        (route_rd0_pyr),
      .s_valid    (rd_valid[0]),
      .s_ready    (rd_ready[0]),
      .s_data     (rd_data[0*BEAT_W+:BEAT_W]),
      .s_eol      (rd_eol[0]),
      .s_eof      (rd_eof[0]),
      .m0_valid   (warp_i0_valid),
      .m0_ready   (warp_i0_ready),
      .m0_data    (warp_i0_data),
      .m0_eol     (warp_i0_eol),
      .m0_eof     (warp_i0_eof),
      .m1_valid   (pyr_in_valid),
      .m1_ready   (pyr_in_ready),
      .m1_data    (pyr_in_data),
      .m1_eol     (pyr_in_eol),
      .m1_eof     (pyr_in_eof)
  );

  rtm_pyr #(
      .LINE_W(LINE_W)
  ) u_pyr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (dp_clear),
      .pass_start(pass_start),
      .pcfg      (pcfg),
      .s_in_valid(pyr_in_valid),
      .s_in_ready(pyr_in_ready),
      .s_in_data (pyr_in_data),
      .s_in_eol  (pyr_in_eol),
      .s_in_eof  (pyr_in_eof),
      .m_lvl_valid(lvl_valid),
      .m_lvl_ready(lvl_ready),
      .m_lvl_data (lvl_data),
      .m_lvl_eol  (lvl_eol),
      .m_lvl_eof  (lvl_eof)
  );

  rtm_warp #(
      .LINE_W(LINE_W),
      .TRI_EN(TRI_EN)
  ) u_warp (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (dp_clear),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_i0_valid  (warp_i0_valid),
      .s_i0_ready  (warp_i0_ready),
      .s_i0_data   (warp_i0_data),
      .s_i0_eol    (warp_i0_eol),
      .s_i0_eof    (warp_i0_eof),
      .s_ip_valid  (rd_valid[1]),
      .s_ip_ready  (rd_ready[1]),
      .s_ip_data   (rd_data[1*BEAT_W+:BEAT_W]),
      .s_ip_eol    (rd_eol[1]),
      .s_ip_eof    (rd_eof[1]),
      .s_im_valid  (rd_valid[2]),
      .s_im_ready  (rd_ready[2]),
      .s_im_data   (rd_data[2*BEAT_W+:BEAT_W]),
      .s_im_eol    (rd_eol[2]),
      .s_im_eof    (rd_eof[2]),
      .s_flow_valid(rd_valid[3]),
      .s_flow_ready(rd_ready[3]),
      .s_flow_data (rd_data[3*BEAT_W+:BEAT_W]),
      .s_flow_eol  (rd_eol[3]),
      .s_flow_eof  (rd_eof[3]),
      .m_luma_valid(luma_valid),
      .m_luma_ready(luma_ready),
      .m_luma_data (luma_data),
      .m_luma_eol  (luma_eol),
      .m_luma_eof  (luma_eof),
      .m_up_valid  (up_valid),
      .m_up_ready  (up_ready),
      .m_up_data   (up_data),
      .m_up_eol    (up_eol),
      .m_up_eof    (up_eof),
      .clamped     (warp_clamped)
  );

  rtm_grad #(
      .LINE_W(LINE_W)
  ) u_grad (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (dp_clear),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_luma_valid(luma_valid),
      .s_luma_ready(luma_ready),
      .s_luma_data (luma_data),
      .s_luma_eol  (luma_eol),
      .s_luma_eof  (luma_eof),
      .m_grad_valid(gcalc_valid),
      .m_grad_ready(gcalc_ready),
      .m_grad_data (gcalc_data),
      .m_grad_eol  (gcalc_eol),
      .m_grad_eof  (gcalc_eof)
  );

  // Leave the second pixel of a transfer empty with one chain
  generate
    if (PAIR == 0) begin : g_one_pixel
      assign du_data[2*RTM_PIX_FLOW_W-1:RTM_PIX_FLOW_W]   = {RTM_PIX_FLOW_W{1'b0}};
      assign gmem_data[2*RTM_PIX_GRAD_W-1:RTM_PIX_GRAD_W] = {RTM_PIX_GRAD_W{1'b0}};
    end
  endgenerate

  // Gradient records read back from memory
  rtm_unpack #(
      .PIX_W(RTM_PIX_GRAD_W),
      .TWO  (PAIR)
  ) u_gmem_unpack (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (dp_clear),
      .row_pixels (pcfg[RTM_PCFG_WIDTH_LSB+:RTM_DIM_W]),
      .s_beat_valid(rd_valid[5]),
      .s_beat_ready(rd_ready[5]),
      .s_beat_data (rd_data[5*BEAT_W+:BEAT_W]),
      .s_beat_eol  (rd_eol[5]),
      .s_beat_eof  (rd_eof[5]),
      .m_pix_valid (gmem_valid),
      .m_pix_ready (gmem_ready),
      .m_pix_data  (gmem_data[PAIR_GRAD_W-1:0]),
      .m_pix_two   (gmem_two),
      .m_pix_eol   (gmem_eol),
      .m_pix_eof   (gmem_eof)
  );

  // The solver takes G from grad in SOLVE0 and from memory otherwise
  rtm_stream_mux #(
      .DATA_W(2 * RTM_PIX_GRAD_W + 1)
  ) u_grad_mux (
      .sel     (route_g_mem),
      .s0_valid(gcalc_valid),
      .s0_ready(gcalc_ready),
      .s0_data ({1'b0, {RTM_PIX_GRAD_W{1'b0}}, gcalc_data}),
      .s0_eol  (gcalc_eol),
      .s0_eof  (gcalc_eof),
      .s1_valid(gmem_valid),
      .s1_ready(gmem_ready),
      .s1_data ({gmem_two, gmem_data}),
      .s1_eol  (gmem_eol),
      .s1_eof  (gmem_eof),
      .m_valid (grad_valid),
      .m_ready (grad_ready),
      .m_data  (grad_data),
      .m_eol   (grad_eol),
      .m_eof   (grad_eof)
  );

  rtm_unpack #(
      .PIX_W(RTM_PIX_FLOW_W),
      .TWO  (PAIR)
  ) u_du_unpack (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (dp_clear),
      .row_pixels (pcfg[RTM_PCFG_WIDTH_LSB+:RTM_DIM_W]),
      .s_beat_valid(rd_valid[4]),
      .s_beat_ready(rd_ready[4]),
      .s_beat_data (rd_data[4*BEAT_W+:BEAT_W]),
      .s_beat_eol  (rd_eol[4]),
      .s_beat_eof  (rd_eof[4]),
      .m_pix_valid (du_valid),
      .m_pix_ready (du_ready),
      .m_pix_data  (du_data[PAIR_FLOW_W-1:0]),
      .m_pix_two   (du_two),
      .m_pix_eol   (du_eol),
      .m_pix_eof   (du_eof)
  );

  rtm_iter #(
      .CHAINS (CHAINS),
      .STAGES (STAGES),
      .CHAIN_W(CHAIN_W)
  ) u_iter (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (dp_clear),
      .pass_start  (pass_start),
      .pcfg        (pcfg),
      .s_du_valid  (du_valid),
      .s_du_ready  (du_ready),
      .s_du_data   (du_data),
      .s_du_two    (du_two),
      .s_du_eol    (du_eol),
      .s_du_eof    (du_eof),
      .s_grad_valid(grad_valid),
      .s_grad_ready(grad_ready),
      .s_grad_data (grad_data[2*RTM_PIX_GRAD_W-1:0]),
      .s_grad_two  (grad_data[2*RTM_PIX_GRAD_W]),
      .s_grad_eol  (grad_eol),
      .s_grad_eof  (grad_eof),
      .m_rec_valid (rec_valid),
      .m_rec_ready (rec_ready),
      .m_rec_data  (rec_data),
      .m_rec_eol   (rec_eol),
      .m_rec_eof   (rec_eof),
      .m_rec1_valid(rec1_valid),
      .m_rec1_ready(rec1_ready),
      .m_rec1_data (rec1_data),
      .m_rec1_eol  (rec1_eol),
      .m_rec1_eof  (rec1_eof),
      .acc_sum     (iter_acc_sum),
      .acc_valid   (iter_acc_valid)
  );

  rtm_prop u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (dp_clear),
      .pass_start (pass_start),
      .pcfg       (pcfg),
      .s_rec_valid(rec_valid),
      .s_rec_ready(rec_ready),
      .s_rec_data (rec_data),
      .s_rec_eol  (rec_eol),
      .s_rec_eof  (rec_eof),
      .s_up_valid (up_valid),
      .s_up_ready (up_ready),
      .s_up_data  (up_data),
      .s_up_eol   (up_eol),
      .s_up_eof   (up_eof),
      .m_rec_valid(prec_valid),
      .m_rec_ready(prec_ready),
      .m_rec_data (prec_data),
      .m_rec_eol  (prec_eol),
      .m_rec_eof  (prec_eof)
  );

  rtm_post #(
      .LINE_W (LINE_W),
      .POST_EN(POST_EN)
  ) u_post (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (dp_clear),
      .pass_start (pass_start),
      .pcfg       (pcfg),
      .s_rec_valid(prec_valid),
      .s_rec_ready(prec_ready),
      .s_rec_data (prec_data),
      .s_rec_eol  (prec_eol),
      .s_rec_eof  (prec_eof),
      .s_lvl_valid(lvl_valid),
      .s_lvl_ready(lvl_ready),
      .s_lvl_data (lvl_data),
      .s_lvl_eol  (lvl_eol),
      .s_lvl_eof  (lvl_eof),
      .m_wr_valid (wr_valid[3:0]),
      .m_wr_ready (wr_ready[3:0]),
      .m_wr_data  (wr_data[4*BEAT_W-1:0]),
      .m_wr_eol   (wr_eol[3:0]),
      .m_wr_eof   (wr_eof[3:0])
  );

  // Pack chain 1's core du of a split SOLVE pass for WR4
  generate
    if (CHAINS == 2) begin : g_wr4
      rtm_pack #(
          .PIX_W (RTM_PIX_FLOW_W),
          .BEAT_W(BEAT_W)
      ) u_wr4_pack (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (dp_clear),
          .s_pix_valid (rec1_valid),
          .s_pix_ready (rec1_ready),
          .s_pix_data  (rec1_data),
          .s_pix_eol   (rec1_eol),
          .s_pix_eof   (rec1_eof),
          .m_beat_valid(wr_valid[4]),
          .m_beat_ready(wr_ready[4]),
          .m_beat_data (wr_data[4*BEAT_W+:BEAT_W]),
          .m_beat_eol  (wr_eol[4]),
          .m_beat_eof  (wr_eof[4])
      );
    end else begin : g_no_wr4
      // verilator lint_off UNUSEDSIGNAL
      wire lane_unused = &{1'b0, wr_ready[4], rec1_valid, rec1_data, rec1_eol, rec1_eof};
      // verilator lint_on UNUSEDSIGNAL
      assign rec1_ready = 1'b0;
      assign wr_valid[4] = 1'b0;
      assign wr_data[4*BEAT_W+:BEAT_W] = {BEAT_W{1'b0}};
      assign wr_eol[4] = 1'b0;
      assign wr_eof[4] = 1'b0;
    end
  endgenerate

endmodule
