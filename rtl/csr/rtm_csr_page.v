// Register page of one context

`include "rtm_widths.vh"

module rtm_csr_page (
    input wire clk,
    input wire rst_n,

    // Register access, at offsets inside the page
    input  wire [11:0] rd_addr,
    output reg         rd_hit,
    output reg  [31:0] rd_value,
    input  wire        wr_valid,
    input  wire [11:0] wr_addr,
    input  wire [31:0] wr_data,
    input  wire [ 3:0] wr_strb,
    output wire        wr_refused,
    input  wire        abort_all,

    // Descriptor queue to the sequencer
    output wire         m_desc_valid,
    input  wire         m_desc_ready,
    output wire [`RTM_DESC_W-1:0] m_desc_data,
    output wire [  3:0] m_desc_count,

    // Completion records from the sequencer
    input  wire         s_cmpl_valid,
    output wire         s_cmpl_ready,
    input  wire [`RTM_CMPL_W-1:0] s_cmpl_data,

    // Commands and status
    output wire        abort_cmd,
    output wire        err_clear_cmd,
    input  wire        seq_busy,
    input  wire        seq_halted,
    input  wire        seq_aborting,
    input  wire        seq_preempted,
    input  wire        seq_drained,
    input  wire        err_valid,
    input  wire [ 7:0] err_code,
    input  wire [ 3:0] err_channel,
    input  wire [ 1:0] err_resp,
    input  wire [31:0] err_addr,
    input  wire        stray_pulse,
    output wire        irq
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DQ_CNT_W = 4;
  localparam integer CQ_CNT_W = 4;

  // Implemented bits of the read-write registers
  localparam [31:0] MASK_FULL = 32'hFFFF_FFFF;
  localparam [31:0] MASK_HALF = 32'h0000_FFFF;
  localparam [31:0] MASK_FLAGS = 32'h0000_0003;
  localparam [31:0] MASK_SIZE = 32'h0FFF_0FFF;
  localparam [31:0] MASK_MODE = 32'h0000_0017;
  localparam [31:0] MASK_KERNEL = 32'hFFFF_01FF;
  localparam [31:0] MASK_IRQ = {{(32 - RTM_IRQ_W) {1'b0}}, {RTM_IRQ_W{1'b1}}};
  localparam [31:0] MASK_STICKY = 32'h0000_0003;
  localparam [31:0] MASK_ATTR = 32'h0000_7F7F;

  // Merge the strobed bytes of a write into a register
  function automatic [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    input [31:0] mask;
    reg [31:0] byte_mask;
    begin
      byte_mask   = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      merge_bytes = ((old_value & ~byte_mask) | (new_value & byte_mask)) & mask;
    end
  endfunction

  // Read-write registers
  reg  [          31:0] desc_tag_reg;
  reg  [          31:0] desc_flags_reg;
  reg  [          31:0] in_base_reg;
  reg  [          31:0] in_stride_reg;
  reg  [          31:0] pyr_base_reg;
  reg  [          31:0] prev_base_reg;
  reg  [          31:0] prev2_base_reg;
  reg  [          31:0] work_base_reg;
  reg  [          31:0] flow_base_reg;
  reg  [          31:0] flow_stride_reg;
  reg  [          31:0] conf_base_reg;
  reg  [          31:0] conf_stride_reg;
  reg  [          31:0] size_reg;
  reg  [          31:0] mode_reg;
  reg  [          31:0] caps_reg;
  reg  [          31:0] thresh_reg;
  reg  [          31:0] budget_reg;
  reg  [          31:0] alpha2_reg;
  reg  [          31:0] pyr_kernel_reg;
  reg  [          31:0] prefilter_reg;
  reg  [          31:0] deriv_reg;
  reg  [          31:0] conf_map_reg;
  reg  [          31:0] axi_attr_reg;
  reg  [          31:0] irq_en_reg;

  // Status registers
  reg  [          31:0] irq_raw_reg;
  reg  [          31:0] sticky_reg;
  reg                   irq_reg;
  reg                   abort_reg;
  reg                   err_clear_reg;
  reg                   inflight_reg;

  // Queue wiring
  wire                  dq_in_ready;
  wire                  dq_out_valid;
  wire [  DQ_CNT_W-1:0] dq_count;
  wire                  cq_out_valid;
  wire [RTM_CMPL_W-1:0] cq_head;
  wire [RTM_CMPL_W-1:0] cq_head_raw;
  wire [  CQ_CNT_W-1:0] cq_count;

  // Decode command writes
  wire                  cmd_write = wr_valid && (wr_addr == RTM_REG_CMD) && wr_strb[0];
  wire                  cmd_abort = (cmd_write & wr_data[RTM_CMD_ABORT]) | abort_all;
  wire                  cmd_push = cmd_write & wr_data[RTM_CMD_PUSH] & ~cmd_abort;
  wire                  cmd_pop = cmd_write & wr_data[RTM_CMD_POP];
  wire                  cmd_err_clear = cmd_write & wr_data[RTM_CMD_ERR_CLEAR];
  wire                  push_refused = cmd_push & ~dq_in_ready;
  wire                  push_taken = cmd_push & dq_in_ready;
  wire                  pop_taken = cmd_pop & cq_out_valid;

  // Handshakes with the sequencer
  wire                  desc_taken = m_desc_valid & m_desc_ready;
  wire                  cmpl_taken = s_cmpl_valid & s_cmpl_ready;
  wire [           1:0] cmpl_outcome = s_cmpl_data[RTM_CMPL_STATUS_LSB+RTM_CQS_OUTCOME_LSB+:2];

  assign wr_refused = push_refused;

  // Decode read data and the mapped offsets of the page
  always @(*) begin
    rd_hit   = 1'b1;
    rd_value = 32'd0;
    case (rd_addr)
      RTM_REG_CMD:               rd_value = 32'd0;
      RTM_REG_STATUS: begin
        rd_value[RTM_STATUS_BUSY]                   = seq_busy;
        rd_value[RTM_STATUS_HALTED]                 = seq_halted;
        rd_value[RTM_STATUS_DRAINED]                = seq_drained;
        rd_value[RTM_STATUS_ABORTING]               = seq_aborting;
        rd_value[RTM_STATUS_DQ_COUNT_LSB+:DQ_CNT_W] = dq_count;
        rd_value[RTM_STATUS_CQ_COUNT_LSB+:CQ_CNT_W] = cq_count;
        rd_value[RTM_STATUS_PREEMPTED]              = seq_preempted;
      end
      RTM_REG_STICKY:            rd_value = sticky_reg;
      RTM_REG_IRQ_RAW:           rd_value = irq_raw_reg;
      RTM_REG_IRQ_EN:            rd_value = irq_en_reg;
      RTM_REG_IRQ_STATUS:        rd_value = irq_raw_reg & irq_en_reg;
      RTM_REG_ERR_STATUS: begin
        rd_value[RTM_ERR_CODE_LSB+:8]    = err_code;
        rd_value[RTM_ERR_CHANNEL_LSB+:4] = err_channel;
        rd_value[RTM_ERR_RESP_LSB+:2]    = err_resp;
        rd_value[RTM_ERR_VALID_BIT]      = err_valid;
      end
      RTM_REG_ERR_ADDR:          rd_value = err_addr;
      RTM_REG_DESC_TAG:          rd_value = desc_tag_reg;
      RTM_REG_DESC_FLAGS:        rd_value = desc_flags_reg;
      RTM_REG_IN_BASE:           rd_value = in_base_reg;
      RTM_REG_IN_STRIDE:         rd_value = in_stride_reg;
      RTM_REG_PYR_BASE:          rd_value = pyr_base_reg;
      RTM_REG_PREV_BASE:         rd_value = prev_base_reg;
      RTM_REG_PREV2_BASE:        rd_value = prev2_base_reg;
      RTM_REG_WORK_BASE:         rd_value = work_base_reg;
      RTM_REG_FLOW_BASE:         rd_value = flow_base_reg;
      RTM_REG_FLOW_STRIDE:       rd_value = flow_stride_reg;
      RTM_REG_CONF_BASE:         rd_value = conf_base_reg;
      RTM_REG_CONF_STRIDE:       rd_value = conf_stride_reg;
      RTM_REG_SIZE:              rd_value = size_reg;
      RTM_REG_MODE:              rd_value = mode_reg;
      RTM_REG_CAPS:              rd_value = caps_reg;
      RTM_REG_THRESH:            rd_value = thresh_reg;
      RTM_REG_BUDGET:            rd_value = budget_reg;
      RTM_REG_ALPHA2:            rd_value = alpha2_reg;
      RTM_REG_PYR_KERNEL:        rd_value = pyr_kernel_reg;
      RTM_REG_PREFILTER:         rd_value = prefilter_reg;
      RTM_REG_DERIV:             rd_value = deriv_reg;
      RTM_REG_CONF_MAP:          rd_value = conf_map_reg;
      RTM_REG_AXI_ATTR:          rd_value = axi_attr_reg;
      RTM_REG_CQ_TAG:            rd_value = cq_head[RTM_CMPL_TAG_LSB+:32];
      RTM_REG_CQ_STATUS:         rd_value = cq_head[RTM_CMPL_STATUS_LSB+:32];
      RTM_REG_CQ_PASSES:         rd_value = cq_head[RTM_CMPL_PASSES_LSB+:32];
      RTM_REG_CQ_CYCLES:         rd_value = cq_head[RTM_CMPL_CYCLES_LSB+:32];
      RTM_REG_CQ_RD_BYTES:       rd_value = cq_head[RTM_CMPL_RD_BYTES_LSB+:32];
      RTM_REG_CQ_WR_BYTES:       rd_value = cq_head[RTM_CMPL_WR_BYTES_LSB+:32];
      RTM_REG_CQ_CLAMPED:        rd_value = cq_head[RTM_CMPL_CLAMPED_LSB+:32];
      RTM_REG_CQ_PREEMPTS:       rd_value = cq_head[RTM_CMPL_PREEMPTS_LSB+:32];
      RTM_REG_CQ_PREEMPT_CYCLES: rd_value = cq_head[RTM_CMPL_PREEMPT_CYCLES_LSB+:32];
      default: begin
        rd_hit   = 1'b0;
        rd_value = 32'd0;
      end
    endcase
  end

  // Update descriptor registers
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_tag_reg    <= 32'd0;
      desc_flags_reg  <= 32'd0;
      in_base_reg     <= 32'd0;
      in_stride_reg   <= 32'd0;
      pyr_base_reg    <= 32'd0;
      prev_base_reg   <= 32'd0;
      prev2_base_reg  <= 32'd0;
      work_base_reg   <= 32'd0;
      flow_base_reg   <= 32'd0;
      flow_stride_reg <= 32'd0;
      conf_base_reg   <= 32'd0;
      conf_stride_reg <= 32'd0;
    end else if (wr_valid) begin
      case (wr_addr)
        RTM_REG_DESC_TAG: desc_tag_reg <= merge_bytes(desc_tag_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_DESC_FLAGS:
        desc_flags_reg <= merge_bytes(desc_flags_reg, wr_data, wr_strb, MASK_FLAGS);
        RTM_REG_IN_BASE: in_base_reg <= merge_bytes(in_base_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_IN_STRIDE: in_stride_reg <= merge_bytes(in_stride_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_PYR_BASE: pyr_base_reg <= merge_bytes(pyr_base_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_PREV_BASE: prev_base_reg <= merge_bytes(prev_base_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_PREV2_BASE:
        prev2_base_reg <= merge_bytes(prev2_base_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_WORK_BASE: work_base_reg <= merge_bytes(work_base_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_FLOW_BASE: flow_base_reg <= merge_bytes(flow_base_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_FLOW_STRIDE:
        flow_stride_reg <= merge_bytes(flow_stride_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_CONF_BASE: conf_base_reg <= merge_bytes(conf_base_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_CONF_STRIDE:
        conf_stride_reg <= merge_bytes(conf_stride_reg, wr_data, wr_strb, MASK_FULL);
        default: ;
      endcase
    end
  end

  // Update job configuration registers
  always @(posedge clk) begin
    if (!rst_n) begin
      size_reg       <= RTM_RST_SIZE;
      mode_reg       <= RTM_RST_MODE;
      caps_reg       <= RTM_RST_CAPS;
      thresh_reg     <= 32'd0;
      budget_reg     <= 32'd0;
      alpha2_reg     <= RTM_RST_ALPHA2;
      pyr_kernel_reg <= RTM_RST_PYR_KERNEL;
      prefilter_reg  <= RTM_RST_PREFILTER;
      deriv_reg      <= RTM_RST_DERIV;
      conf_map_reg   <= RTM_RST_CONF_MAP;
      axi_attr_reg   <= RTM_RST_AXI_ATTR;
      irq_en_reg     <= 32'd0;
    end else if (wr_valid) begin
      case (wr_addr)
        RTM_REG_SIZE: size_reg <= merge_bytes(size_reg, wr_data, wr_strb, MASK_SIZE);
        RTM_REG_MODE: mode_reg <= merge_bytes(mode_reg, wr_data, wr_strb, MASK_MODE);
        RTM_REG_CAPS: caps_reg <= merge_bytes(caps_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_THRESH: thresh_reg <= merge_bytes(thresh_reg, wr_data, wr_strb, MASK_HALF);
        RTM_REG_BUDGET: budget_reg <= merge_bytes(budget_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_ALPHA2: alpha2_reg <= merge_bytes(alpha2_reg, wr_data, wr_strb, MASK_HALF);
        RTM_REG_PYR_KERNEL:
        pyr_kernel_reg <= merge_bytes(pyr_kernel_reg, wr_data, wr_strb, MASK_KERNEL);
        RTM_REG_PREFILTER: prefilter_reg <= merge_bytes(prefilter_reg, wr_data, wr_strb, MASK_FULL);
        RTM_REG_DERIV: deriv_reg <= merge_bytes(deriv_reg, wr_data, wr_strb, MASK_HALF);
        RTM_REG_CONF_MAP: conf_map_reg <= merge_bytes(conf_map_reg, wr_data, wr_strb, MASK_HALF);
        RTM_REG_AXI_ATTR: axi_attr_reg <= merge_bytes(axi_attr_reg, wr_data, wr_strb, MASK_ATTR);
        RTM_REG_IRQ_EN: irq_en_reg <= merge_bytes(irq_en_reg, wr_data, wr_strb, MASK_IRQ);
        default: ;
      endcase
    end
  end

  // Pack the queue entry
  wire [RTM_DESC_W-1:0] desc_entry;

  assign desc_entry[RTM_DESC_TAG_LSB+:32]         = desc_tag_reg;
  assign desc_entry[RTM_DESC_FLAGS_LSB+:2]        = desc_flags_reg[1:0];
  assign desc_entry[RTM_DESC_IN_BASE_LSB+:32]     = in_base_reg;
  assign desc_entry[RTM_DESC_IN_STRIDE_LSB+:32]   = in_stride_reg;
  assign desc_entry[RTM_DESC_PYR_BASE_LSB+:32]    = pyr_base_reg;
  assign desc_entry[RTM_DESC_PREV_BASE_LSB+:32]   = prev_base_reg;
  assign desc_entry[RTM_DESC_PREV2_BASE_LSB+:32]  = prev2_base_reg;
  assign desc_entry[RTM_DESC_WORK_BASE_LSB+:32]   = work_base_reg;
  assign desc_entry[RTM_DESC_FLOW_BASE_LSB+:32]   = flow_base_reg;
  assign desc_entry[RTM_DESC_FLOW_STRIDE_LSB+:32] = flow_stride_reg;
  assign desc_entry[RTM_DESC_CONF_BASE_LSB+:32]   = conf_base_reg;
  assign desc_entry[RTM_DESC_CONF_STRIDE_LSB+:32] = conf_stride_reg;
  assign desc_entry[RTM_DESC_WIDTH_LSB+:12]       = size_reg[11:0];
  assign desc_entry[RTM_DESC_HEIGHT_LSB+:12]      = size_reg[27:16];
  assign desc_entry[RTM_DESC_LEVELS_LSB+:3]       = mode_reg[RTM_MODE_LEVELS_LSB+:3];
  assign desc_entry[RTM_DESC_TRI_BIT]             = mode_reg[RTM_MODE_TRI_BIT];
  assign desc_entry[RTM_DESC_CAPS_LSB+:32]        = caps_reg;
  assign desc_entry[RTM_DESC_THRESH_LSB+:16]      = thresh_reg[15:0];
  assign desc_entry[RTM_DESC_BUDGET_LSB+:32]      = budget_reg;
  assign desc_entry[RTM_DESC_ALPHA2_LSB+:16]      = alpha2_reg[15:0];
  assign desc_entry[RTM_DESC_K0_LSB+:9]           = pyr_kernel_reg[8:0];
  assign desc_entry[RTM_DESC_K1_LSB+:8]           = pyr_kernel_reg[23:16];
  assign desc_entry[RTM_DESC_K2_LSB+:8]           = pyr_kernel_reg[31:24];
  assign desc_entry[RTM_DESC_P0_LSB+:16]          = prefilter_reg[15:0];
  assign desc_entry[RTM_DESC_P1_LSB+:16]          = prefilter_reg[31:16];
  assign desc_entry[RTM_DESC_D1_LSB+:16]          = deriv_reg[15:0];
  assign desc_entry[RTM_DESC_GAIN_LSB+:16]        = conf_map_reg[15:0];
  assign desc_entry[RTM_DESC_ATTR_LSB+:16]        = axi_attr_reg[15:0];

  // Descriptor queue, emptied by an abort
  rtm_fifo #(
      .DATA_W(RTM_DESC_W),
      .DEPTH (RTM_DQ_DEPTH),
      .CNT_W (DQ_CNT_W)
  ) u_desc_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (cmd_abort),
      .s_valid(push_taken),
      .s_ready(dq_in_ready),
      .s_data (desc_entry),
      .m_valid(dq_out_valid),
      .m_ready(m_desc_ready & m_desc_valid),
      .m_data (m_desc_data),
      .count  (dq_count)
  );

  assign m_desc_count = dq_count;

  // Offer a job only when its completion record is sure to fit
  wire [CQ_CNT_W:0] cq_claimed = {1'b0, cq_count} + {{CQ_CNT_W{1'b0}}, inflight_reg};

  assign m_desc_valid = dq_out_valid && (cq_claimed < RTM_CQ_DEPTH[CQ_CNT_W:0]);

  // Track the job between descriptor and completion
  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= 1'b0;
    end else if (desc_taken != cmpl_taken) begin
      inflight_reg <= desc_taken;
    end
  end

  // Completion queue
  rtm_fifo #(
      .DATA_W (RTM_CMPL_W),
      .DEPTH  (RTM_CQ_DEPTH),
      .CNT_W  (CQ_CNT_W),
      .USE_RAM(0)
  ) u_cmpl_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .s_valid(s_cmpl_valid),
      .s_ready(s_cmpl_ready),
      .s_data (s_cmpl_data),
      .m_valid(cq_out_valid),
      .m_ready(pop_taken),
      .m_data (cq_head_raw),
      .count  (cq_count)
  );

  assign cq_head = cq_out_valid ? cq_head_raw : {RTM_CMPL_W{1'b0}};

  // Collect interrupt events
  reg [31:0] irq_set;
  reg [31:0] irq_clear;
  reg [31:0] sticky_set;
  reg [31:0] sticky_clear;

  always @(*) begin
    irq_set                         = 32'd0;
    irq_set[RTM_IRQ_DONE]           = cmpl_taken && (cmpl_outcome == RTM_OUT_DONE);
    irq_set[RTM_IRQ_ERROR]          = cmpl_taken && (cmpl_outcome == RTM_OUT_ERROR);
    irq_set[RTM_IRQ_ABORTED]        = cmpl_taken && (cmpl_outcome == RTM_OUT_ABORTED);
    irq_set[RTM_IRQ_OVERFLOW]       = push_refused;
    irq_set[RTM_IRQ_STRAY]          = stray_pulse;

    sticky_set                      = 32'd0;
    sticky_set[RTM_STICKY_OVERFLOW] = push_refused;
    sticky_set[RTM_STICKY_STRAY]    = stray_pulse;

    irq_clear                       = 32'd0;
    if (wr_valid && (wr_addr == RTM_REG_IRQ_RAW)) begin
      irq_clear = merge_bytes(32'd0, wr_data, wr_strb, MASK_IRQ);
    end
    sticky_clear = 32'd0;
    if (wr_valid && (wr_addr == RTM_REG_STICKY)) begin
      sticky_clear = merge_bytes(32'd0, wr_data, wr_strb, MASK_STICKY);
    end
  end

  // Keep raw and sticky bits, a new event wins over a clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_raw_reg <= 32'd0;
      sticky_reg  <= 32'd0;
      irq_reg     <= 1'b0;
    end else begin
      irq_raw_reg <= ((irq_raw_reg & ~irq_clear) | irq_set) & MASK_IRQ;
      sticky_reg  <= ((sticky_reg & ~sticky_clear) | sticky_set) & MASK_STICKY;
      irq_reg     <= |(irq_raw_reg & irq_en_reg);
    end
  end

  // Register the command pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_reg     <= 1'b0;
      err_clear_reg <= 1'b0;
    end else begin
      abort_reg     <= cmd_abort;
      err_clear_reg <= cmd_err_clear;
    end
  end

  assign abort_cmd     = abort_reg;
  assign err_clear_cmd = err_clear_reg;
  assign irq           = irq_reg;

endmodule
