// Jacobi solver chain

`include "rtm_widths.vh"

module rtm_iter #(
    // verilator lint_off UNUSEDPARAM
    parameter integer CHAINS    = 1,
    // verilator lint_on UNUSEDPARAM
    parameter integer STAGES    = 32,
    parameter integer CHAIN_W   = 960,
    parameter integer IN_DEPTH  = 4,
    parameter integer OUT_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire         pass_start,
    input wire [`RTM_PCFG_W-1:0] pcfg,

    // Up to two pixels a transfer, the first in the low half
    input  wire         s_du_valid,
    output wire         s_du_ready,
    input  wire [ 63:0] s_du_data,
    input  wire         s_du_two,
    // verilator lint_off UNUSEDSIGNAL
    // Input flags are checked by the bound checker, positions come from pcfg
    input  wire         s_du_eol,
    input  wire         s_du_eof,
    // verilator lint_on UNUSEDSIGNAL

    input  wire         s_grad_valid,
    output wire         s_grad_ready,
    input  wire [127:0] s_grad_data,
    input  wire         s_grad_two,
    // verilator lint_off UNUSEDSIGNAL
    input  wire         s_grad_eol,
    input  wire         s_grad_eof,
    // verilator lint_on UNUSEDSIGNAL

    // Records in raster order, or chain 0's core in a split SOLVE pass
    output wire         m_rec_valid,
    input  wire         m_rec_ready,
    output wire [ 95:0] m_rec_data,
    output wire         m_rec_eol,
    output wire         m_rec_eof,

    // Chain 1's core du in a split SOLVE pass
    output wire         m_rec1_valid,
    input  wire         m_rec1_ready,
    output wire [ 31:0] m_rec1_data,
    output wire         m_rec1_eol,
    output wire         m_rec1_eof,

    output wire [47:0] acc_sum,
    output wire        acc_valid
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
  localparam [1:0] MODE_BYPASS = 2'd3;

  // Decode the pass configuration
  // verilator lint_off UNUSEDSIGNAL
  // Coefficients, level, sx0 and sw do not concern the chain
  wire [`RTM_PCFG_W-1:0] pcfg_used = pcfg;
  // verilator lint_on UNUSEDSIGNAL

  wire [2:0] cfg_kind = pcfg_used[RTM_PCFG_KIND_LSB+:3];
  wire [DIM_W-1:0] cfg_width = pcfg_used[RTM_PCFG_WIDTH_LSB+:DIM_W];
  wire [DIM_W-1:0] cfg_height = pcfg_used[RTM_PCFG_HEIGHT_LSB+:DIM_W];
  wire cfg_du_zero = pcfg_used[RTM_PCFG_DU_ZERO_BIT];
  wire cfg_g_read = pcfg_used[RTM_PCFG_G_READ_BIT];
  wire cfg_iterate = (cfg_kind == RTM_PASS_SOLVE0) || (cfg_kind == RTM_PASS_SOLVE) ||
      (cfg_kind == RTM_PASS_FINAL);
  wire cfg_prop = (cfg_kind == RTM_PASS_PROP);
  wire cfg_grad = (cfg_kind == RTM_PASS_GRAD);
  wire cfg_bypass = cfg_prop || cfg_grad;
  wire cfg_striped = pcfg_used[RTM_PCFG_STRIPED_BIT] && cfg_iterate;
  wire [DIM_W-1:0] cfg_core_lo = pcfg_used[RTM_PCFG_CORE_LO_LSB+:DIM_W];
  wire [DIM_W-1:0] cfg_core_hi = pcfg_used[RTM_PCFG_CORE_HI_LSB+:DIM_W];
  localparam integer LAG_ADD_I = STAGE_LAT + 1;
  localparam [DIM_W:0] LAG_ADD = LAG_ADD_I[DIM_W:0];
  // verilator lint_off UNUSEDSIGNAL
  // The lag fits the buffer address because an iterating pass never exceeds
  // CHAIN_W. Bypass passes can be wider, but they leave the buffer idle.
  wire [DIM_W:0] cfg_lag = {1'b0, cfg_width} + LAG_ADD;
  // verilator lint_on UNUSEDSIGNAL

  reg [1:0] mode_reg;
  reg [DIM_W-1:0] width_reg;
  reg [DIM_W-1:0] height_reg;
  reg read_du_reg;
  reg read_g_reg;
  reg [DELAY_ADDR_W-1:0] lag_reg;
  reg [DIM_W-1:0] core_lo_reg;
  reg [DIM_W-1:0] core_hi_reg;
  reg advance_reg;

  wire restart = clear | pass_start;
  wire chain_mode = (mode_reg == MODE_FEED) || (mode_reg == MODE_FLUSH);

  // Pair du and gradient words
  wire in_s_ready;
  wire in_m_valid;
  wire [IN_W-1:0] in_m_data;
  wire [IN_CNT_W-1:0] in_count;
  wire in_push;
  wire in_pop;

  reg [DIM_W-1:0] take_col_reg;
  reg [DIM_W-1:0] take_row_reg;
  reg take_done_reg;

  wire take_mode = (mode_reg == MODE_FEED) || (mode_reg == MODE_BYPASS);
  wire take_open = take_mode & ~take_done_reg & in_s_ready;
  wire du_ok = ~read_du_reg | s_du_valid;
  wire g_ok = ~read_g_reg | s_grad_valid;
  wire take_col_last = (take_col_reg == width_reg - 1'b1);
  wire take_last = take_col_last && (take_row_reg == height_reg - 1'b1);

  assign in_push = take_open & du_ok & g_ok;
  assign s_du_ready = take_open & read_du_reg & g_ok;
  assign s_grad_ready = take_open & read_g_reg & du_ok;

  wire [IN_W-1:0] in_s_data = {
    read_g_reg ? s_grad_data[RTM_PIX_GRAD_W-1:0] : {RTM_PIX_GRAD_W{1'b0}},
    read_du_reg ? s_du_data[RTM_PIX_FLOW_W-1:0] : {RTM_PIX_FLOW_W{1'b0}}
  };

  // verilator lint_off UNUSEDSIGNAL
  wire second_unused = ^{s_du_data[63:32], s_du_two, s_grad_data[127:64], s_grad_two, m_rec1_ready};
  // verilator lint_on UNUSEDSIGNAL
  assign m_rec1_valid = 1'b0;
  assign m_rec1_data = 32'd0;
  assign m_rec1_eol = 1'b0;
  assign m_rec1_eof = 1'b0;

  rtm_fifo #(
      .DATA_W(IN_W),
      .DEPTH (IN_DEPTH)
  ) u_in_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(in_push),
      .s_ready(in_s_ready),
      .s_data (in_s_data),
      .m_valid(in_m_valid),
      .m_ready(in_pop),
      .m_data (in_m_data),
      .count  (in_count)
  );

  // Count accepted pixels so the pass reads exactly one frame
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      take_col_reg  <= {DIM_W{1'b0}};
      take_row_reg  <= {DIM_W{1'b0}};
      take_done_reg <= 1'b0;
    end else if (in_push) begin
      if (take_col_last) begin
        take_col_reg <= {DIM_W{1'b0}};
        take_row_reg <= take_row_reg + 1'b1;
      end else begin
        take_col_reg <= take_col_reg + 1'b1;
      end
      if (take_last) begin
        take_done_reg <= 1'b1;
      end
    end
  end

  // Queue records with their row flags
  wire out_s_valid;
  wire out_s_ready;
  wire [OUT_W-1:0] out_s_data;
  wire out_m_valid;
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
      .m_valid(out_m_valid),
      .m_ready(m_rec_ready),
      .m_data (out_m_data),
      .count  (out_count)
  );

  assign m_rec_valid = out_m_valid;
  assign m_rec_data  = out_m_data[RTM_REC_W-1:0];
  assign m_rec_eol   = out_m_data[RTM_REC_W];
  assign m_rec_eof   = out_m_data[RTM_REC_W+1];

  // Count the head position in chain and bypass
  reg [DIM_W-1:0] head_col_reg;
  reg [DIM_W-1:0] head_row_reg;

  wire head_col_last = (head_col_reg == width_reg - 1'b1);
  wire head_last = head_col_last && (head_row_reg == height_reg - 1'b1);
  wire chain_pop = advance_reg && (mode_reg == MODE_FEED);
  wire bypass_pop = (mode_reg == MODE_BYPASS) && in_m_valid && out_s_ready;

  assign in_pop = chain_pop | bypass_pop;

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

  // Count the tail position and keep the core columns. An unstriped pass has
  // its core from column 0 to width - 1, so it keeps every record.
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

  assign out_s_valid = (mode_reg == MODE_BYPASS) ? in_m_valid : core_push;
  assign out_s_data = (mode_reg == MODE_BYPASS) ? {head_last, head_col_last, in_m_data} :
      {tail_core_last & tail_row_last, tail_core_last, tail_g, tail_data};

  // Follow the pass mode
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      mode_reg <= MODE_IDLE;
    end else if (pass_start) begin
      mode_reg <= cfg_iterate ? MODE_FEED : cfg_bypass ? MODE_BYPASS : MODE_IDLE;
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
        MODE_BYPASS: begin
          if (bypass_pop && head_last) begin
            mode_reg <= MODE_IDLE;
          end
        end
        default: begin
          mode_reg <= MODE_IDLE;
        end
      endcase
    end
  end

  // Latch the pass configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      width_reg   <= {DIM_W{1'b0}};
      height_reg  <= {DIM_W{1'b0}};
      read_du_reg <= 1'b0;
      read_g_reg  <= 1'b0;
      lag_reg     <= {DELAY_ADDR_W{1'b0}};
      core_lo_reg <= {DIM_W{1'b0}};
      core_hi_reg <= {DIM_W{1'b0}};
    end else if (pass_start) begin
      width_reg   <= cfg_width;
      height_reg  <= cfg_height;
      read_du_reg <= (cfg_iterate && (cfg_kind != RTM_PASS_SOLVE0) && !cfg_du_zero) || cfg_prop;
      read_g_reg  <= cfg_iterate || (cfg_prop && cfg_g_read) || cfg_grad;
      lag_reg     <= cfg_lag[DELAY_ADDR_W-1:0];
      core_lo_reg <= cfg_striped ? cfg_core_lo : {DIM_W{1'b0}};
      core_hi_reg <= cfg_striped ? cfg_core_hi : cfg_width - 1'b1;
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
  wire advance_next = chain_mode && !chain_end && in_ok && out_ok && !restart;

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
  // settles four clocks after the last record, and a pass_start before then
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
