// Sequencer pass control

`include "rtm_widths.vh"

module rtm_seq_ctrl (
    input wire clk,
    input wire rst_n,

    // Job steps
    input wire start,
    input wire load,
    input wire launch,
    input wire copy,
    input wire clear,
    input wire cancel,

    // Planned pass
    input wire [ 2:0] kind,
    input wire [ 2:0] level,
    input wire [ 2:0] nlevels,
    input wire        tri_mode,
    input wire [11:0] width,
    input wire [11:0] height,
    input wire [11:0] level_width,
    input wire [11:0] level_height,
    input wire        stripe,
    input wire        du_skip,
    input wire [11:0] read_start,
    input wire [11:0] read_width,
    input wire [11:0] core_width,
    input wire [11:0] core_lo,
    input wire [11:0] core_hi,
    input wire        split,
    input wire [11:0] cut,

    // Solver settings of the job
    input wire [ 8:0] k0,
    input wire [ 7:0] k1,
    input wire [ 7:0] k2,
    input wire [15:0] p0,
    input wire [15:0] p1,
    input wire [15:0] d1,
    input wire [15:0] alpha2,
    input wire [15:0] gain,

    // Datapath and DMA control
    output wire [`RTM_PCFG_W-1:0] pcfg,
    output wire         route_rd0_pyr,
    output wire         route_g_mem,
    output wire         pass_start,
    output wire         dp_clear,
    output wire         dma_abort,
    output wire         dma_clear,
    output wire         dma_count_clear
);

  // The shared definitions hold many constants this unit does not use.
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [RTM_PCFG_W-1:0] pcfg_reg;
  reg route_rd0_pyr_reg;
  reg route_g_mem_reg;
  reg pass_start_reg;
  reg dp_clear_reg;
  reg dma_abort_reg;
  reg dma_clear_reg;
  reg dma_count_clear_reg;

  // Build the pass configuration ahead of pass_start
  wire [11:0] pass_width = (kind == RTM_PASS_PYR) ? width : stripe ? read_width : level_width;
  wire pass_du_zero = (kind == RTM_PASS_SOLVE0) || (kind == RTM_PASS_GRAD) || du_skip;
  wire g_from_memory = (kind != RTM_PASS_SOLVE0) && (kind != RTM_PASS_GRAD);
  wire iterating = (kind == RTM_PASS_SOLVE0) || (kind == RTM_PASS_SOLVE) ||
                   (kind == RTM_PASS_FINAL);

  always @(posedge clk) begin
    if (!rst_n) begin
      pcfg_reg          <= {RTM_PCFG_W{1'b0}};
      route_rd0_pyr_reg <= 1'b0;
      route_g_mem_reg   <= 1'b0;
    end else if (load) begin
      pcfg_reg                          <= {RTM_PCFG_W{1'b0}};
      pcfg_reg[RTM_PCFG_KIND_LSB+:3]    <= kind;
      pcfg_reg[RTM_PCFG_LEVEL_LSB+:3]   <= level;
      pcfg_reg[RTM_PCFG_WIDTH_LSB+:12]  <= pass_width;
      pcfg_reg[RTM_PCFG_HEIGHT_LSB+:12] <= (kind == RTM_PASS_PYR) ? height : level_height;
      pcfg_reg[RTM_PCFG_NLEVELS_LSB+:3] <= nlevels;
      pcfg_reg[RTM_PCFG_TRI_BIT]        <= tri_mode;
      pcfg_reg[RTM_PCFG_COARSEST_BIT]   <= (kind != RTM_PASS_PYR) && (level == nlevels);
      pcfg_reg[RTM_PCFG_OUTPUT_BIT]     <= (level == 3'd1);
      pcfg_reg[RTM_PCFG_DU_ZERO_BIT]    <= pass_du_zero;
      pcfg_reg[RTM_PCFG_G_READ_BIT]     <= (kind == RTM_PASS_PROP) && (level == 3'd1);
      pcfg_reg[RTM_PCFG_K0_LSB+:9]      <= k0;
      pcfg_reg[RTM_PCFG_K1_LSB+:8]      <= k1;
      pcfg_reg[RTM_PCFG_K2_LSB+:8]      <= k2;
      pcfg_reg[RTM_PCFG_P0_LSB+:16]     <= p0;
      pcfg_reg[RTM_PCFG_P1_LSB+:16]     <= p1;
      pcfg_reg[RTM_PCFG_D1_LSB+:16]     <= d1;
      pcfg_reg[RTM_PCFG_ALPHA2_LSB+:16] <= alpha2;
      pcfg_reg[RTM_PCFG_GAIN_LSB+:16]   <= gain;
      route_rd0_pyr_reg                 <= (kind == RTM_PASS_PYR);
      route_g_mem_reg                   <= g_from_memory;

      if (stripe) begin
        pcfg_reg[RTM_PCFG_STRIPED_BIT]     <= 1'b1;
        pcfg_reg[RTM_PCFG_SX0_LSB+:12]     <= read_start;
        pcfg_reg[RTM_PCFG_SW_LSB+:12]      <= core_width;
        pcfg_reg[RTM_PCFG_CORE_LO_LSB+:12] <= core_lo;
        pcfg_reg[RTM_PCFG_CORE_HI_LSB+:12] <= core_hi;
      end

      if (iterating && split) begin
        pcfg_reg[RTM_PCFG_SPLIT_BIT]    <= 1'b1;
        pcfg_reg[RTM_PCFG_CUT_LSB+:12]  <= cut;
      end
    end
  end

  // Register the control pulses. A copy pass starts no datapath unit, and the
  // DMA counts the traffic of each pass from its launch.
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_start_reg      <= 1'b0;
      dp_clear_reg        <= 1'b0;
      dma_abort_reg       <= 1'b0;
      dma_clear_reg       <= 1'b0;
      dma_count_clear_reg <= 1'b0;
    end else begin
      pass_start_reg      <= launch && !cancel && !copy;
      dp_clear_reg        <= start || clear;
      dma_abort_reg       <= cancel;
      dma_clear_reg       <= clear;
      dma_count_clear_reg <= launch;
    end
  end

  assign pcfg = pcfg_reg;
  assign route_rd0_pyr = route_rd0_pyr_reg;
  assign route_g_mem = route_g_mem_reg;
  assign pass_start = pass_start_reg;
  assign dp_clear = dp_clear_reg;
  assign dma_abort = dma_abort_reg;
  assign dma_clear = dma_clear_reg;
  assign dma_count_clear = dma_count_clear_reg;

endmodule
