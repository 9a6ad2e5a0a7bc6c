// Warp flow upsampler

module rtm_warp_up #(
    parameter integer LINE_W    = 960,
    parameter integer DIM_W     = 12,
    parameter integer OUT_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire             start,
    input wire             cfg_coarsest,
    input wire [DIM_W-1:0] cfg_width,
    input wire [DIM_W-1:0] cfg_height,

    input  wire         s_flow_valid,
    output wire         s_flow_ready,
    input  wire [255:0] s_flow_data,
    // Row and frame ends are recounted here and checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         s_flow_eol,
    input  wire         s_flow_eof,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire        m_up_valid,
    input  wire        m_up_ready,
    output wire [31:0] m_up_data,
    output wire        m_up_eol,
    output wire        m_up_eof
);

  // The shared header has more constants than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "rtm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = RTM_PIX_FLOW_W;
  localparam integer COMP_W = RTM_FLOW_W;
  localparam integer COARSE_MAX = (LINE_W + 1) / 2;
  localparam integer PAIRS = (COARSE_MAX + 1) / 2;
  localparam integer ADDR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam integer PAIRS_PER_BEAT = RTM_AXI_DATA_W / (2 * WORD_W);
  localparam integer PAIR_IDX_W = $clog2(PAIRS_PER_BEAT);
  localparam integer OUT_W = WORD_W + 2;
  localparam integer CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer FLIGHT_W = 3;

  // Pass state
  reg coarsest_reg;
  reg [DIM_W-1:0] x_last_reg;
  reg [DIM_W-1:0] y_last_reg;
  reg [DIM_W-1:0] xc_last_reg;
  reg [DIM_W-1:0] yc_last_reg;
  reg [DIM_W-1:0] pair_last_reg;
  reg fill_active_reg;
  reg out_active_reg;

  // Fill side
  reg [RTM_AXI_DATA_W-1:0] beat_reg;
  reg beat_valid_reg;
  reg [PAIR_IDX_W-1:0] pair_reg;
  reg [DIM_W-1:0] fill_pair_reg;
  reg [DIM_W-1:0] fill_row_reg;

  // Issue side
  reg [DIM_W-1:0] x_reg;
  reg [DIM_W-1:0] y_reg;
  reg [FLIGHT_W-1:0] flight_reg;
  reg [DIM_W-1:0] need_row_reg;

  // Pipeline
  reg [3:0] valid_reg;
  reg x_odd1_reg;
  reg y_odd1_reg;
  reg xc_odd1_reg;
  reg yc_odd1_reg;
  reg x_edge1_reg;
  reg y_edge1_reg;
  reg zero1_reg;
  reg eol1_reg;
  reg eof1_reg;
  reg [WORD_W-1:0] a2_reg;
  reg [WORD_W-1:0] b2_reg;
  reg [WORD_W-1:0] c2_reg;
  reg [WORD_W-1:0] d2_reg;
  reg x_odd2_reg;
  reg y_odd2_reg;
  reg eol2_reg;
  reg eof2_reg;
  reg [COMP_W:0] h0u3_reg;
  reg [COMP_W:0] h0v3_reg;
  reg [COMP_W:0] h1u3_reg;
  reg [COMP_W:0] h1v3_reg;
  reg y_odd3_reg;
  reg eol3_reg;
  reg eof3_reg;
  reg [WORD_W-1:0] up4_reg;
  reg eol4_reg;
  reg eof4_reg;

  wire [CNT_W-1:0] fifo_count;
  // The issue credit keeps the output FIFO from filling, as the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Coarse row slots, banked by row and column parity
  reg [3:0] bank_rd_en;
  reg [ADDR_W-1:0] bank_rd_addr[0:3];
  wire [WORD_W-1:0] bank_rd_data[0:3];
  wire [3:0] bank_wr_en;
  wire [ADDR_W-1:0] bank_wr_addr;
  wire [WORD_W-1:0] even_word;
  wire [WORD_W-1:0] odd_word;

  // Load coarse rows two words a clock
  wire fill_credit = ({1'b0, fill_row_reg} <= {2'b0, y_reg[DIM_W-1:1]} + 1'b1);
  wire fill_write = beat_valid_reg && fill_active_reg && fill_credit;
  wire row_done = (fill_pair_reg == pair_last_reg);
  wire beat_done = (pair_reg == PAIRS_PER_BEAT[PAIR_IDX_W-1:0] - 1'b1) || row_done;
  wire last_row = (fill_row_reg == yc_last_reg);

  assign s_flow_ready = fill_active_reg && (!beat_valid_reg || (fill_write && beat_done));
  assign even_word = beat_reg[pair_reg*2*WORD_W+:WORD_W];
  assign odd_word = beat_reg[pair_reg*2*WORD_W+WORD_W+:WORD_W];
  assign bank_wr_en = {
    fill_write & fill_row_reg[0],
    fill_write & fill_row_reg[0],
    fill_write & ~fill_row_reg[0],
    fill_write & ~fill_row_reg[0]
  };
  assign bank_wr_addr = fill_pair_reg[ADDR_W-1:0];

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      rtm_ram_1r1w #(
          .DATA_W(WORD_W),
          .DEPTH (PAIRS)
      ) u_ram (
          .clk    (clk),
          .wr_en  (bank_wr_en[bank]),
          .wr_addr(bank_wr_addr),
          .wr_data(bank[0] ? odd_word : even_word),
          .rd_en  (bank_rd_en[bank]),
          .rd_addr(bank_rd_addr[bank]),
          .rd_data(bank_rd_data[bank])
      );
    end
  endgenerate

  // Latch the pass and fill coarse rows
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      coarsest_reg    <= 1'b0;
      x_last_reg      <= {DIM_W{1'b0}};
      y_last_reg      <= {DIM_W{1'b0}};
      xc_last_reg     <= {DIM_W{1'b0}};
      yc_last_reg     <= {DIM_W{1'b0}};
      pair_last_reg   <= {DIM_W{1'b0}};
      fill_active_reg <= 1'b0;
      beat_valid_reg  <= 1'b0;
      pair_reg        <= {PAIR_IDX_W{1'b0}};
      fill_pair_reg   <= {DIM_W{1'b0}};
      fill_row_reg    <= {DIM_W{1'b0}};
    end else if (start) begin
      coarsest_reg    <= cfg_coarsest;
      x_last_reg      <= cfg_width - 1'b1;
      y_last_reg      <= cfg_height - 1'b1;
      xc_last_reg     <= (cfg_width - 1'b1) >> 1;
      yc_last_reg     <= (cfg_height - 1'b1) >> 1;
      pair_last_reg   <= (cfg_width - 1'b1) >> 2;
      fill_active_reg <= !cfg_coarsest;
      beat_valid_reg  <= 1'b0;
      pair_reg        <= {PAIR_IDX_W{1'b0}};
      fill_pair_reg   <= {DIM_W{1'b0}};
      fill_row_reg    <= {DIM_W{1'b0}};
    end else begin
      if (s_flow_valid && s_flow_ready) begin
        beat_valid_reg <= 1'b1;
      end else if (fill_write && beat_done) begin
        beat_valid_reg <= 1'b0;
      end
      if (fill_write) begin
        pair_reg <= beat_done ? {PAIR_IDX_W{1'b0}} : pair_reg + 1'b1;
        fill_pair_reg <= row_done ? {DIM_W{1'b0}} : fill_pair_reg + 1'b1;
        if (row_done) begin
          fill_row_reg <= fill_row_reg + 1'b1;
          if (last_row) begin
            fill_active_reg <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_flow_valid && s_flow_ready) begin
      beat_reg <= s_flow_data;
    end
  end

  // Find the coarse neighbourhood of the next output pixel
  wire [DIM_W-1:0] xc = x_reg >> 1;
  wire [DIM_W-1:0] yc = y_reg >> 1;
  wire x_edge = (xc == xc_last_reg);
  wire y_bottom = (yc == yc_last_reg);
  wire y_edge = !y_reg[0] || y_bottom;
  wire rows_ready = coarsest_reg || (fill_row_reg > need_row_reg);
  wire credit = ({1'b0, fifo_count} + {{(CNT_W + 1 - FLIGHT_W) {1'b0}}, flight_reg}) <
                OUT_DEPTH[CNT_W:0];
  wire issue = out_active_reg && rows_ready && credit;
  wire x_last = (x_reg == x_last_reg);
  wire y_last = (y_reg == y_last_reg);
  wire [ADDR_W-1:0] even_addr = (xc[0] && !x_edge) ? xc[ADDR_W:1] + 1'b1 : xc[ADDR_W:1];
  wire [ADDR_W-1:0] odd_addr = xc[ADDR_W:1];

  always @(*) begin
    bank_rd_en = 4'b0000;
    if (issue && !coarsest_reg) begin
      bank_rd_en[{yc[0], 1'b0}]  = 1'b1;
      bank_rd_en[{yc[0], 1'b1}]  = 1'b1;
      bank_rd_en[{!yc[0], 1'b0}] = !y_edge;
      bank_rd_en[{!yc[0], 1'b1}] = !y_edge;
    end
    bank_rd_addr[0] = even_addr;
    bank_rd_addr[1] = odd_addr;
    bank_rd_addr[2] = even_addr;
    bank_rd_addr[3] = odd_addr;
  end

  // Walk the level in raster order, keeping the last coarse row the next output row needs
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out_active_reg <= 1'b0;
      x_reg          <= {DIM_W{1'b0}};
      y_reg          <= {DIM_W{1'b0}};
      need_row_reg   <= {DIM_W{1'b0}};
    end else if (start) begin
      out_active_reg <= 1'b1;
      x_reg          <= {DIM_W{1'b0}};
      y_reg          <= {DIM_W{1'b0}};
      need_row_reg   <= {DIM_W{1'b0}};
    end else if (issue) begin
      x_reg <= x_last ? {DIM_W{1'b0}} : x_reg + 1'b1;
      if (x_last) begin
        y_reg <= y_reg + 1'b1;
        need_row_reg <= (!y_reg[0] && y_bottom) ? yc : yc + 1'b1;
        if (y_last) begin
          out_active_reg <= 1'b0;
        end
      end
    end
  end

  // Count pixels between issue and the output FIFO
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg  <= 4'b0000;
      flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      valid_reg <= {valid_reg[2:0], issue};
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} -
                    {{(FLIGHT_W - 1) {1'b0}}, valid_reg[3]};
    end
  end

  // Carry the pixel position to the RAM output
  always @(posedge clk) begin
    x_odd1_reg  <= x_reg[0];
    y_odd1_reg  <= y_reg[0];
    xc_odd1_reg <= xc[0];
    yc_odd1_reg <= yc[0];
    x_edge1_reg <= x_edge;
    y_edge1_reg <= y_edge;
    zero1_reg   <= coarsest_reg;
    eol1_reg    <= x_last;
    eof1_reg    <= x_last && y_last;
  end

  // Select the four neighbours
  wire [WORD_W-1:0] near_a = bank_rd_data[{yc_odd1_reg, xc_odd1_reg}];
  wire [WORD_W-1:0] near_b = x_edge1_reg ? near_a : bank_rd_data[{yc_odd1_reg, !xc_odd1_reg}];
  wire [WORD_W-1:0] near_c = y_edge1_reg ? near_a : bank_rd_data[{!yc_odd1_reg, xc_odd1_reg}];
  wire [WORD_W-1:0] near_d = y_edge1_reg ? near_b :
                             (x_edge1_reg ? near_c : bank_rd_data[{!yc_odd1_reg, !xc_odd1_reg}]);

  always @(posedge clk) begin
    a2_reg     <= zero1_reg ? {WORD_W{1'b0}} : near_a;
    b2_reg     <= zero1_reg ? {WORD_W{1'b0}} : near_b;
    c2_reg     <= zero1_reg ? {WORD_W{1'b0}} : near_c;
    d2_reg     <= zero1_reg ? {WORD_W{1'b0}} : near_d;
    x_odd2_reg <= x_odd1_reg;
    y_odd2_reg <= y_odd1_reg;
    eol2_reg   <= eol1_reg;
    eof2_reg   <= eof1_reg;
  end

  // Interpolate along the row
  wire signed [COMP_W:0] au = {a2_reg[COMP_W-1], a2_reg[COMP_W-1:0]};
  wire signed [COMP_W:0] bu = {b2_reg[COMP_W-1], b2_reg[COMP_W-1:0]};
  wire signed [COMP_W:0] cu = {c2_reg[COMP_W-1], c2_reg[COMP_W-1:0]};
  wire signed [COMP_W:0] du = {d2_reg[COMP_W-1], d2_reg[COMP_W-1:0]};
  wire signed [COMP_W:0] av = {a2_reg[WORD_W-1], a2_reg[WORD_W-1:COMP_W]};
  wire signed [COMP_W:0] bv = {b2_reg[WORD_W-1], b2_reg[WORD_W-1:COMP_W]};
  wire signed [COMP_W:0] cv = {c2_reg[WORD_W-1], c2_reg[WORD_W-1:COMP_W]};
  wire signed [COMP_W:0] dv = {d2_reg[WORD_W-1], d2_reg[WORD_W-1:COMP_W]};

  always @(posedge clk) begin
    h0u3_reg   <= au + (x_odd2_reg ? bu : au);
    h1u3_reg   <= cu + (x_odd2_reg ? du : cu);
    h0v3_reg   <= av + (x_odd2_reg ? bv : av);
    h1v3_reg   <= cv + (x_odd2_reg ? dv : cv);
    y_odd3_reg <= y_odd2_reg;
    eol3_reg   <= eol2_reg;
    eof3_reg   <= eof2_reg;
  end

  // Interpolate down the column, round and saturate
  // Bit 0 of the sums falls away in the halving
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [COMP_W+1:0] sum_u = {h0u3_reg[COMP_W], h0u3_reg} + {h1u3_reg[COMP_W], h1u3_reg} + 1'b1;
  wire signed [COMP_W+1:0] sum_v = {h0v3_reg[COMP_W], h0v3_reg} + {h1v3_reg[COMP_W], h1v3_reg} + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [COMP_W:0] mix_u = y_odd3_reg ? sum_u[COMP_W+1:1] : h0u3_reg;
  wire signed [COMP_W:0] mix_v = y_odd3_reg ? sum_v[COMP_W+1:1] : h0v3_reg;

  function [COMP_W-1:0] sat_comp;
    input [COMP_W:0] value;
    begin
      if (value[COMP_W] != value[COMP_W-1]) begin
        sat_comp = value[COMP_W] ? {1'b1, {(COMP_W - 1) {1'b0}}} : {1'b0, {(COMP_W - 1) {1'b1}}};
      end else begin
        sat_comp = value[COMP_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    up4_reg  <= {sat_comp(mix_v), sat_comp(mix_u)};
    eol4_reg <= eol3_reg;
    eof4_reg <= eof3_reg;
  end

  // Output FIFO, never full thanks to the issue credit
  rtm_fifo #(
      .DATA_W(OUT_W),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear || start),
      .s_valid(valid_reg[3]),
      .s_ready(fifo_ready),
      .s_data ({eof4_reg, eol4_reg, up4_reg}),
      .m_valid(m_up_valid),
      .m_ready(m_up_ready),
      .m_data ({m_up_eof, m_up_eol, m_up_data}),
      .count  (fifo_count)
  );

endmodule
