// Rotuma-OFA register file

`include "rtm_widths.vh"

module rtm_csr #(
    parameter integer STAGES  = 32,
    parameter integer LINE_W  = 960,
    parameter integer CHAIN_W = 960,
    parameter integer CHAINS = 1,
    parameter integer SPAD_EN = 1,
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
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are accepted and not checked.
    input  wire [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Descriptor queues to the sequencer, context c at bits [c * RTM_DESC_W +: RTM_DESC_W]
    output wire [   1:0] m_desc_valid,
    input  wire [   1:0] m_desc_ready,
    output wire [`RTM_NUM_CTX*`RTM_DESC_W-1:0] m_desc_data,
    output wire [   7:0] m_desc_count,

    // Completion records from the sequencer, context c at bits [c * RTM_CMPL_W +: RTM_CMPL_W]
    input  wire [  1:0] s_cmpl_valid,
    output wire [  1:0] s_cmpl_ready,
    input  wire [`RTM_NUM_CTX*`RTM_CMPL_W-1:0] s_cmpl_data,

    // Commands and status, one bit or field per context
    output wire [ 1:0] abort_cmd,
    output wire [ 1:0] err_clear_cmd,
    output wire [ 1:0] sched_mode,
    input  wire [ 1:0] seq_busy,
    input  wire [ 1:0] seq_halted,
    input  wire [ 1:0] seq_aborting,
    input  wire [ 1:0] seq_preempted,
    input  wire [ 1:0] seq_saved,
    input  wire [ 1:0] seq_drained,
    input  wire        seq_gdrained,
    input  wire        seq_running,
    input  wire        seq_run_ctx,
    input  wire [ 1:0] seq_mode,
    input  wire [ 1:0] err_valid,
    input  wire [15:0] err_code,
    input  wire [ 7:0] err_channel,
    input  wire [ 3:0] err_resp,
    input  wire [63:0] err_addr,
    input  wire [ 1:0] stray_pulse,
    output wire [ 1:0] irq
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Refuse a build whose packed fields do not fill their buses
  if (!RTM_WIDTHS_OK) begin : g_width_error
    $error("rtm_csr: a packed bus of rtm_widths.vh does not match its fields in rtm_defs.vh");
  end

  // Build identification
  localparam [31:0] BUILD_STAGES_VALUE = {CHAIN_W[15:0], CHAINS[7:0], STAGES[7:0]};
  localparam [31:0] BUILD_LINES_VALUE = {LINE_W[14:0], 1'b0, LINE_W[15:0]};
  localparam [31:0] BUILD_OPTIONS_VALUE = {29'd0, (TRI_EN != 0), (POST_EN != 0), (SPAD_EN != 0)};

  // APB access phase
  reg         pready_reg;
  wire        access = s_apb_psel & s_apb_penable & pready_reg;
  wire        wr_access = access & s_apb_pwrite;
  wire        rd_access = access & ~s_apb_pwrite;

  // Address decode
  reg  [11:0] addr_reg;
  reg         global_hit;
  reg  [31:0] global_value;
  wire        hit;
  wire [31:0] rd_value;

  // Global registers
  reg  [ 1:0] sched_reg;

  // Page wiring
  wire [ 1:0] page_hit;
  wire [63:0] page_value;
  wire [ 1:0] page_write;
  wire [ 1:0] page_refused;

  // Split the address into a page and an offset inside it. Addresses from
  // 0x400 up belong to no page.
  wire        rd_in_map = (addr_reg[11:10] == 2'd0);
  wire        rd_page = addr_reg[9];
  wire [11:0] rd_offset = {3'd0, addr_reg[8:0]};
  wire        wr_in_map = wr_access & (s_apb_paddr[11:10] == 2'd0);
  wire        wr_page = s_apb_paddr[9];
  wire [11:0] wr_offset = {3'd0, s_apb_paddr[8:0]};

  assign page_write = {wr_in_map & wr_page, wr_in_map & ~wr_page};

  // Decode global register writes
  wire sched_write = wr_in_map && (wr_offset == RTM_REG_SCHED) && s_apb_pstrb[0];
  wire sched_refused = sched_write && (s_apb_pwdata[RTM_SCHED_MODE_LSB+:2] == 2'd3);
  wire gcmd_abort = wr_in_map && (wr_offset == RTM_REG_GCMD) && s_apb_pstrb[0] &&
      s_apb_pwdata[RTM_GCMD_ABORT];

  // Generate PREADY, low throughout reset
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg <= 1'b0;
    end else begin
      pready_reg <= 1'b1;
    end
  end

  // Hold the address of the transfer through its access phase
  // The read data and PSLVERR are decoded from this register rather than from
  // PADDR, so that no path runs from PADDR to PRDATA. It has no reset, because
  // a transfer can begin in the last cycle of reset.
  always @(posedge clk) begin
    if (!(s_apb_psel && s_apb_penable)) begin
      addr_reg <= s_apb_paddr;
    end
  end

  // Decode the global registers, which read the same from both pages
  always @(*) begin
    global_hit   = 1'b1;
    global_value = 32'd0;
    case (rd_offset)
      RTM_REG_ID:            global_value = RTM_ID_VALUE;
      RTM_REG_BUILD_STAGES:  global_value = BUILD_STAGES_VALUE;
      RTM_REG_BUILD_LINES:   global_value = BUILD_LINES_VALUE;
      RTM_REG_BUILD_OPTIONS: global_value = BUILD_OPTIONS_VALUE;
      RTM_REG_SCHED:         global_value[RTM_SCHED_MODE_LSB+:2] = sched_reg;
      RTM_REG_GSTATUS: begin
        global_value[RTM_GSTATUS_DRAINED]          = seq_gdrained;
        global_value[RTM_GSTATUS_RUNNING]          = seq_running;
        global_value[RTM_GSTATUS_RUN_CTX]          = seq_run_ctx;
        global_value[RTM_GSTATUS_PREEMPTED_LSB+:2] = seq_preempted;
        global_value[RTM_GSTATUS_SAVED_LSB+:2]     = seq_saved;
        global_value[RTM_GSTATUS_MODE_LSB+:2]      = seq_mode;
      end
      RTM_REG_GCMD:          global_value = 32'd0;
      default: begin
        global_hit   = 1'b0;
        global_value = 32'd0;
      end
    endcase
  end

  assign hit = rd_in_map & (global_hit | page_hit[rd_page]);
  assign rd_value = !rd_in_map ? 32'd0 : global_hit ? global_value : page_value[rd_page*32+:32];

  assign s_apb_pready = pready_reg;
  assign s_apb_prdata = rd_access ? rd_value : 32'd0;
  assign s_apb_pslverr = access & (~hit | (|page_refused) | sched_refused);

  // Keep the scheduling mode, a write of the reserved mode is refused
  always @(posedge clk) begin
    if (!rst_n) begin
      sched_reg <= RTM_SCHED_EQUAL;
    end else if (sched_write && !sched_refused) begin
      sched_reg <= s_apb_pwdata[RTM_SCHED_MODE_LSB+:2];
    end
  end

  assign sched_mode = sched_reg;

  // One register page per context
  genvar ctx;
  generate
    for (ctx = 0; ctx < RTM_NUM_CTX; ctx = ctx + 1) begin : g_page
      rtm_csr_page u_page (
          .clk          (clk),
          .rst_n        (rst_n),
          .rd_addr      (rd_offset),
          .rd_hit       (page_hit[ctx]),
          .rd_value     (page_value[ctx*32+:32]),
          .wr_valid     (page_write[ctx]),
          .wr_addr      (wr_offset),
          .wr_data      (s_apb_pwdata),
          .wr_strb      (s_apb_pstrb),
          .wr_refused   (page_refused[ctx]),
          .abort_all    (gcmd_abort),
          .m_desc_valid (m_desc_valid[ctx]),
          .m_desc_ready (m_desc_ready[ctx]),
          .m_desc_data  (m_desc_data[ctx*RTM_DESC_W+:RTM_DESC_W]),
          .m_desc_count (m_desc_count[ctx*4+:4]),
          .s_cmpl_valid (s_cmpl_valid[ctx]),
          .s_cmpl_ready (s_cmpl_ready[ctx]),
          .s_cmpl_data  (s_cmpl_data[ctx*RTM_CMPL_W+:RTM_CMPL_W]),
          .abort_cmd    (abort_cmd[ctx]),
          .err_clear_cmd(err_clear_cmd[ctx]),
          .seq_busy     (seq_busy[ctx]),
          .seq_halted   (seq_halted[ctx]),
          .seq_aborting (seq_aborting[ctx]),
          .seq_preempted(seq_preempted[ctx]),
          .seq_drained  (seq_drained[ctx]),
          .err_valid    (err_valid[ctx]),
          .err_code     (err_code[ctx*8+:8]),
          .err_channel  (err_channel[ctx*4+:4]),
          .err_resp     (err_resp[ctx*2+:2]),
          .err_addr     (err_addr[ctx*32+:32]),
          .stray_pulse  (stray_pulse[ctx]),
          .irq          (irq[ctx])
      );
    end
  endgenerate

endmodule
