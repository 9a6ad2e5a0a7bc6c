// Jacobi solver chain

module rtm_iter_chain #(
    parameter integer STAGES    = 32,
    parameter integer CHAIN_W   = 960,
    parameter integer IN_DEPTH  = 4,
    parameter integer OUT_DEPTH = ((CHAIN_W - STAGES) / 8) * 8 + 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire restart,

    // Column range and core of the chain, taken on start
    input wire        start,
    input wire [11:0] cfg_width,
    input wire [11:0] cfg_height,
    input wire [11:0] cfg_core_lo,
    input wire [11:0] cfg_core_hi,

    // One pixel a transfer, gradient above du
    input  wire        s_valid,
    output wire        s_ready,
    input  wire [95:0] s_data,

    // Core records with the row flags of the core
    output wire        m_valid,
    input  wire        m_ready,
    output wire [95:0] m_data,
    output wire        m_eol,
    output wire        m_eof,

    output wire [47:0] acc_sum,
    output wire        acc_valid,
    output wire        busy
);
  // verilator lint_off UNUSEDPARAM
  // Shared definitions, most of which other units use
  `include "rtm_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Match these to rtm_iter_stage. A stage registers its gradient record by
  // G_STEP steps after (x+1, y+1) arrives and emits (x, y) STAGE_LAT after.
  localparam integer STAGE_LAT = 20;
  localparam integer G_STEP = 7;
  localparam integer LEAD = STAGE_LAT - G_STEP;

  localparam integer DELAY_DEPTH = CHAIN_W + 1 + STAGE_LAT;
  localparam integer DELAY_ADDR_W = (DELAY_DEPTH > 1) ? $clog2(DELAY_DEPTH) : 1;
  localparam integer DIM_W = RTM_DIM_W;
  localparam integer IN_W = RTM_PIX_GRAD_W + RTM_PIX_FLOW_W;
  localparam integer OUT_W = RTM_REC_W + 2;
  localparam integer IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_FEED = 2'd1;
  localparam [1:0] MODE_FLUSH = 2'd2;

  localparam integer LAG_ADD_I = STAGE_LAT + 1;
  localparam [DIM_W:0] LAG_ADD = LAG_ADD_I[DIM_W:0];
  // verilator lint_off UNUSEDSIGNAL
  // The lag fits the buffer address because a range never exceeds CHAIN_W
  wire [DIM_W:0] cfg_lag = {1'b0, cfg_width} + LAG_ADD;
  // verilator lint_on UNUSEDSIGNAL

  reg [1:0] mode_reg;
  reg [DIM_W-1:0] width_reg;
  reg [DIM_W-1:0] height_reg;
  reg [DELAY_ADDR_W-1:0] lag_reg;
  reg [DIM_W-1:0] core_lo_reg;
  reg [DIM_W-1:0] core_hi_reg;
  reg advance_reg;

  wire chain_mode = (mode_reg == MODE_FEED) || (mode_reg == MODE_FLUSH);

  assign busy = chain_mode;

  // Queue pixels at the head
  // verilator lint_off UNUSEDSIGNAL
  // The bound checker reads the FIFO flags, the enable keeps them right
  wire in_m_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [IN_W-1:0] in_m_data;
  wire [IN_CNT_W-1:0] in_count;
  wire in_pop;

  rtm_fifo #(
      .DATA_W(IN_W),
      .DEPTH (IN_DEPTH)
  ) u_in_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(in_m_valid),
      .m_ready(in_pop),
      .m_data (in_m_data),
      .count  (in_count)
  );

  // Queue records with their row flags
  wire out_s_valid;
  // verilator lint_off UNUSEDSIGNAL
  wire out_s_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [OUT_W-1:0] out_s_data;
  wire [OUT_W-1:0] out_m_data;
  wire [OUT_CNT_W-1:0] out_count;

  rtm_fifo #(
      .DATA_W(OUT_W),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(out_s_valid),
      .s_ready(out_s_ready),
      .s_data (out_s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (out_m_data),
      .count  (out_count)
  );

  assign m_data = out_m_data[RTM_REC_W-1:0];
  assign m_eol  = out_m_data[RTM_REC_W];
  assign m_eof  = out_m_data[RTM_REC_W+1];

  // Count the head position
  reg [DIM_W-1:0] head_col_reg;
  reg [DIM_W-1:0] head_row_reg;

  wire head_col_last = (head_col_reg == width_reg - 1'b1);
  wire head_last = head_col_last && (head_row_reg == height_reg - 1'b1);
  wire chain_pop = advance_reg && (mode_reg == MODE_FEED);

  assign in_pop = chain_pop;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      head_col_reg <= {DIM_W{1'b0}};
      head_row_reg <= {DIM_W{1'b0}};
    end else if (in_pop) begin
      if (head_col_last) begin
        head_col_reg <= {DIM_W{1'b0}};
        head_row_reg <= head_row_reg + 1'b1;
      end else begin
        head_col_reg <= head_col_reg + 1'b1;
      end
    end
  end

  // Take records from the last stage
  wire [STAGES:0] chain_valid;
  wire [STAGES:0] chain_eol;
  wire [STAGES:0] chain_eof;
  wire [32*(STAGES+1)-1:0] chain_data;
  // verilator lint_off UNUSEDSIGNAL
  // Only the last stage's centre and record are used, the rest are pruned
  wire [32*STAGES-1:0] chain_centre;
  wire [64*STAGES-1:0] chain_g;
  // verilator lint_on UNUSEDSIGNAL

  wire tail_valid = chain_valid[STAGES];
  wire tail_eol = chain_eol[STAGES];
  wire tail_eof = chain_eof[STAGES];
  wire [31:0] tail_data = chain_data[32*STAGES+:32];
  wire [31:0] tail_centre = chain_centre[32*(STAGES-1)+:32];
  wire [63:0] tail_g = chain_g[64*(STAGES-1)+:64];
  wire chain_push = advance_reg & tail_valid;
  wire chain_end = chain_push & tail_eof;

  // Count the tail position and keep the core columns. A range without
  // stripe or split has its core from column 0 to width - 1.
  reg [DIM_W-1:0] tail_col_reg;
  reg [DIM_W-1:0] tail_row_reg;

  wire tail_core = (tail_col_reg >= core_lo_reg) && (tail_col_reg <= core_hi_reg);
  wire tail_core_last = (tail_col_reg == core_hi_reg);
  wire tail_row_last = (tail_row_reg == height_reg - 1'b1);
  wire core_push = chain_push & tail_core;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      tail_col_reg <= {DIM_W{1'b0}};
      tail_row_reg <= {DIM_W{1'b0}};
    end else if (chain_push) begin
      if (tail_eol) begin
        tail_col_reg <= {DIM_W{1'b0}};
        tail_row_reg <= tail_row_reg + 1'b1;
      end else begin
        tail_col_reg <= tail_col_reg + 1'b1;
      end
    end
  end

  assign out_s_valid = core_push;
  assign out_s_data = {tail_core_last & tail_row_last, tail_core_last, tail_g, tail_data};

  // Follow the pass
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      mode_reg <= MODE_IDLE;
    end else if (restart || start) begin
      mode_reg <= start ? MODE_FEED : MODE_IDLE;
    end else begin
      case (mode_reg)
        MODE_FEED: begin
          if (chain_pop && head_last) begin
            mode_reg <= MODE_FLUSH;
          end
        end
        MODE_FLUSH: begin
          if (chain_end) begin
            mode_reg <= MODE_IDLE;
          end
        end
        // Leave idle and the spare state only on a start or restart, so that
        // a stall holds every state
        default: begin
          mode_reg <= mode_reg;
        end
      endcase
    end
  end

  // Latch the range
  always @(posedge clk) begin
    if (!rst_n) begin
      width_reg   <= {DIM_W{1'b0}};
      height_reg  <= {DIM_W{1'b0}};
      lag_reg     <= {DELAY_ADDR_W{1'b0}};
      core_lo_reg <= {DIM_W{1'b0}};
      core_hi_reg <= {DIM_W{1'b0}};
    end else if (start) begin
      width_reg   <= cfg_width;
      height_reg  <= cfg_height;
      lag_reg     <= cfg_lag[DELAY_ADDR_W-1:0];
      core_lo_reg <= cfg_core_lo;
      core_hi_reg <= cfg_core_hi;
    end
  end

  // Register the chain enable. The input FIFO must still hold a pixel after
  // this clock's pop and the output FIFO must have room for a push on the
  // next clock, counting this clock's push. In steady state the input FIFO
  // settles at two entries and the output FIFO at one, so four entries each
  // give one pixel a clock without a bubble.
  wire feed_next = (mode_reg == MODE_FEED) && !(chain_pop && head_last);
  wire in_ok = !feed_next || (in_count > {{(IN_CNT_W - 1) {1'b0}}, chain_pop});
  wire [OUT_CNT_W:0] out_fill = {1'b0, out_count} + {{OUT_CNT_W{1'b0}}, chain_push};
  wire out_ok = (out_fill < OUT_DEPTH[OUT_CNT_W:0]);
  wire advance_next = chain_mode && !chain_end && in_ok && out_ok && !restart && !start;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      advance_reg <= 1'b0;
    end else begin
      advance_reg <= advance_next;
    end
  end

  // Start du LEAD steps behind its gradient record. The delay buffer hands
  // stage k the record that entered k lags earlier, which is then exactly
  // when the stage needs it.
  reg [LEAD:0] lead_valid;
  reg [LEAD:0] lead_eol;
  reg [LEAD:0] lead_eof;
  reg [31:0] lead_data[0:LEAD];
  reg [63:0] head_g_reg;

  integer step;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      lead_valid <= {(LEAD + 1) {1'b0}};
    end else if (advance_reg) begin
      lead_valid <= {lead_valid[LEAD-1:0], chain_pop};
    end
  end

  always @(posedge clk) begin
    if (advance_reg) begin
      lead_eol <= {lead_eol[LEAD-1:0], head_col_last};
      lead_eof <= {lead_eof[LEAD-1:0], head_last};
      lead_data[0] <= in_m_data[RTM_PIX_FLOW_W-1:0];
      for (step = 1; step <= LEAD; step = step + 1) begin
        lead_data[step] <= lead_data[step-1];
      end
      head_g_reg <= in_m_data[IN_W-1:RTM_PIX_FLOW_W];
    end
  end

  assign chain_valid[0] = lead_valid[LEAD];
  assign chain_eol[0] = lead_eol[LEAD];
  assign chain_eof[0] = lead_eof[LEAD];
  assign chain_data[31:0] = lead_data[LEAD];

  // Delay gradient records one stage lag per slot
  wire [64*STAGES-1:0] delay_slots;

  rtm_iter_gdelay #(
      .STAGES(STAGES),
      .DEPTH (DELAY_DEPTH)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(restart),
      .en     (advance_reg),
      .lag    (lag_reg),
      .g_new  (head_g_reg),
      .slots  (delay_slots)
  );

  // Chain the stages. The layout build places the stage as a hard block laid
  // out at the layout size of its own, which takes no parameters.
`ifdef RTM_ITER_STAGE_BLOCK
`define RTM_ITER_STAGE_PARAMS
`else
`define RTM_ITER_STAGE_PARAMS #(.LINE_W(CHAIN_W), .DIM_W(DIM_W))
`endif
  genvar k;
  generate
    for (k = 0; k < STAGES; k = k + 1) begin : g_stage
      rtm_iter_stage `RTM_ITER_STAGE_PARAMS u_stage (
          .clk       (clk),
          .rst_n     (rst_n),
          .restart   (restart),
          .en_next   (advance_next),
          .width     (width_reg),
          .height    (height_reg),
          .in_valid  (chain_valid[k]),
          .in_eol    (chain_eol[k]),
          .in_eof    (chain_eof[k]),
          .in_data   (chain_data[32*k+:32]),
          .g_in      (delay_slots[64*k+:64]),
          .out_valid (chain_valid[k+1]),
          .out_eol   (chain_eol[k+1]),
          .out_eof   (chain_eof[k+1]),
          .out_data  (chain_data[32*(k+1)+:32]),
          .out_centre(chain_centre[32*k+:32]),
          .out_g     (chain_g[64*k+:64])
      );
    end
  endgenerate
`undef RTM_ITER_STAGE_PARAMS

  // Accumulate the change of the core columns at the last stage. The sum
  // settles four clocks after the last record, and a restart before then
  // drops it.
  reg acc1_valid_reg;
  reg acc1_last_reg;
  reg signed [RTM_DU_W:0] diff_u_reg;
  reg signed [RTM_DU_W:0] diff_v_reg;
  reg signed [RTM_DU_W:0] neg_u_reg;
  reg signed [RTM_DU_W:0] neg_v_reg;
  reg acc2_valid_reg;
  reg acc2_last_reg;
  reg [RTM_DU_W+1:0] pair_reg;
  reg acc3_last_reg;
  reg [31:0] acc_lo_reg;
  reg acc_carry_reg;
  reg [RTM_ACC_W-33:0] acc_hi_reg;
  reg acc_valid_reg;

  wire signed [15:0] tail_u = tail_data[15:0];
  wire signed [15:0] tail_v = tail_data[31:16];
  wire signed [15:0] centre_u = tail_centre[15:0];
  wire signed [15:0] centre_v = tail_centre[31:16];
  wire [RTM_DU_W:0] mag_u = diff_u_reg[RTM_DU_W] ? neg_u_reg : diff_u_reg;
  wire [RTM_DU_W:0] mag_v = diff_v_reg[RTM_DU_W] ? neg_v_reg : diff_v_reg;
  wire [32:0] lo_sum = {1'b0, acc_lo_reg} + {15'd0, pair_reg};

  // Form both signs of each change
  always @(posedge clk) begin
    diff_u_reg <= tail_u - centre_u;
    diff_v_reg <= tail_v - centre_v;
    neg_u_reg  <= centre_u - tail_u;
    neg_v_reg  <= centre_v - tail_v;
    pair_reg   <= {1'b0, mag_u} + {1'b0, mag_v};
  end

  // Accumulate, the upper word one clock behind its carry
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      acc1_valid_reg <= 1'b0;
      acc1_last_reg  <= 1'b0;
      acc2_valid_reg <= 1'b0;
      acc2_last_reg  <= 1'b0;
      acc3_last_reg  <= 1'b0;
      acc_lo_reg     <= 32'd0;
      acc_carry_reg  <= 1'b0;
      acc_hi_reg     <= {(RTM_ACC_W - 32) {1'b0}};
      acc_valid_reg  <= 1'b0;
    end else begin
      acc1_valid_reg <= core_push;
      acc1_last_reg  <= chain_end;
      acc2_valid_reg <= acc1_valid_reg;
      acc2_last_reg  <= acc1_last_reg;
      acc3_last_reg  <= acc2_last_reg;
      if (acc2_valid_reg) begin
        acc_lo_reg <= lo_sum[31:0];
      end
      acc_carry_reg <= acc2_valid_reg & lo_sum[32];
      acc_hi_reg    <= acc_hi_reg + {{(RTM_ACC_W - 33) {1'b0}}, acc_carry_reg};
      if (acc3_last_reg) begin
        acc_valid_reg <= 1'b1;
      end
    end
  end

  assign acc_sum   = {acc_hi_reg, acc_lo_reg};
  assign acc_valid = acc_valid_reg;

endmodule
