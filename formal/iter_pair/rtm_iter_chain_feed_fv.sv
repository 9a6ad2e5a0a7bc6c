// Solver chain feed proof harness

module rtm_iter_chain_feed_fv #(
    parameter integer STAGES    = 2,
    parameter integer CHAIN_W   = 10,
    parameter integer MIN_WIDTH = 1,
    parameter integer MAX_WIDTH = CHAIN_W,
    parameter integer LEMMAS    = 1
) (
    input wire        clk,
    input wire        rst_n,
    input wire        clear,
    input wire        restart,
    input wire        start,
    input wire [11:0] cfg_width,
    input wire [11:0] cfg_height,
    input wire [11:0] cfg_core_lo,
    input wire [11:0] cfg_core_hi,
    input wire        s_valid,
    input wire [95:0] s_data,
    input wire        m_ready
);

  localparam integer DIM_W = 12;

  wire live = rst_n & ~restart;

  // Start in reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;

  // Note any enable since the last reset or restart, as the checker does
  wire advance = u_chain.advance_reg;
  wire en_since = u_check.seen_en_reg;

  // Drive the chain as the solver does. A clear always comes with a restart,
  // the chain is started only before its first enable after a restart, and
  // its range is at most CHAIN_W columns and at least one row.
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
    if (clear) assume (restart);
    if (live && (en_since || advance)) assume (!start);
    if (rst_n && start) begin
      assume (cfg_width >= MIN_WIDTH && cfg_width <= MAX_WIDTH);
      assume (cfg_height != 12'd0);
    end
  end

  wire        s_ready;
  wire        m_valid;
  // The records, flags and sums come from the stages, which the script cuts
  // out, so that they are free in every clock
  wire [95:0] m_data;
  wire        m_eol;
  wire        m_eof;
  wire [47:0] acc_sum;
  wire        acc_valid;
  wire        busy;

  rtm_iter_chain #(
      .STAGES (STAGES),
      .CHAIN_W(CHAIN_W)
  ) u_chain (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .restart    (restart),
      .start      (start),
      .cfg_width  (cfg_width),
      .cfg_height (cfg_height),
      .cfg_core_lo(cfg_core_lo),
      .cfg_core_hi(cfg_core_hi),
      .s_valid    (s_valid),
      .s_ready    (s_ready),
      .s_data     (s_data),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_data),
      .m_eol      (m_eol),
      .m_eof      (m_eof),
      .acc_sum    (acc_sum),
      .acc_valid  (acc_valid),
      .busy       (busy)
  );

  // Check the first stage's input against the feed of the stage and chain
  // proofs
  rtm_iter_feed_check #(
      .STAGES (STAGES),
      .DIM_W  (DIM_W),
      .OUTPUTS(0),
      .ROUTE  (0),
      .LINE_W (CHAIN_W)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .advance_reg (u_chain.advance_reg),
      .advance_next(u_chain.advance_next),
      .start       (start),
      .cfg_width   (cfg_width),
      .cfg_height  (cfg_height),
      .width       (u_chain.width_reg),
      .height      (u_chain.height_reg),
      .first_col   ({DIM_W{1'b0}}),
      .chain_valid (u_chain.chain_valid),
      .chain_eol   (u_chain.chain_eol),
      .chain_eof   (u_chain.chain_eof),
      .first_data  (u_chain.chain_data[7:0]),
      .first_centre(u_chain.chain_centre[7:0])
  );

  // Strengthen the induction with the state of the lead registers. Each slot
  // keeps beside it the head position of the pixel it holds. The test bug
  // task leaves these out, so that only the feed checks can reject it.
  // LEAD must match rtm_iter_chain.
  localparam integer LEAD = 13;
  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_FEED = 2'd1;
  localparam [1:0] MODE_FLUSH = 2'd2;

  wire [1:0] mode = u_chain.mode_reg;
  wire [LEAD:0] slot_valid = u_chain.lead_valid;
  wire [LEAD:0] slot_eol = u_chain.lead_eol;
  wire [LEAD:0] slot_eof = u_chain.lead_eof;
  wire [DIM_W-1:0] width = u_chain.width_reg;
  wire [DIM_W-1:0] height = u_chain.height_reg;
  wire [DIM_W-1:0] head_col = u_chain.head_col_reg;
  wire [DIM_W-1:0] head_row = u_chain.head_row_reg;
  wire [DIM_W-1:0] in_col = u_check.col_reg[0];
  wire [DIM_W-1:0] in_row = u_check.row_reg[0];
  wire in_started = u_check.started_reg[0];
  wire in_all = u_check.all_reg[0];

  reg [DIM_W-1:0] slot_col_reg[0:LEAD];
  reg [DIM_W-1:0] slot_row_reg[0:LEAD];
  integer slot;

  always @(posedge clk) begin
    if (advance) begin
      slot_col_reg[0] <= head_col;
      slot_row_reg[0] <= head_row;
      for (slot = 1; slot <= LEAD; slot = slot + 1) begin
        slot_col_reg[slot] <= slot_col_reg[slot-1];
        slot_row_reg[slot] <= slot_row_reg[slot-1];
      end
    end
  end

  // Check the mode, the size and the checker's state
  always @(*) begin
    if (LEMMAS != 0 && past_valid_reg) begin
      l_mode : assert (mode != 2'd3);
      if (in_started || slot_valid != 0 || mode == MODE_FLUSH || head_col != 0 ||
          head_row != 0) begin
        l_seen : assert (en_since);
      end
      if (mode == MODE_IDLE) l_idle : assert (!advance);
      if (mode != MODE_IDLE || u_check.seen_en_reg || advance) begin
        l_size : assert (width != 0 && width <= MAX_WIDTH && height != 0);
      end
      if (mode == MODE_FEED) l_feed_head : assert (head_col < width && head_row < height);
      if (mode == MODE_FEED && !slot_valid[0]) begin
        l_feed_empty : assert (slot_valid == 0 && head_col == 0 && head_row == 0 &&
                               !in_started && in_col == 0 && in_row == 0);
      end
      if (mode == MODE_FLUSH && slot_valid == 0) l_flush_all : assert (in_all);
      if (in_started && !in_all) l_in_next : assert (slot_valid[LEAD]);
      if (in_all) l_all : assert (slot_valid == 0 && mode != MODE_FEED);
      if (!in_started) l_not_started : assert (in_col == 0 && in_row == 0 && !in_all);
      if (!in_all && (in_started || mode != MODE_IDLE)) begin
        l_in_range : assert (in_col < width && in_row < height);
      end
    end
  end

  // Check each slot's flags, range and order, and that the pixels in the
  // lead registers follow each other without a gap
  genvar k;
  generate
    for (k = 0; k <= LEAD; k = k + 1) begin : g_slot
      wire [DIM_W-1:0] col = slot_col_reg[k];
      wire [DIM_W-1:0] row = slot_row_reg[k];
      wire col_last = (col == width - 1'b1);
      wire [DIM_W-1:0] next_col = col_last ? {DIM_W{1'b0}} : col + 1'b1;
      wire [DIM_W-1:0] next_row = col_last ? row + 1'b1 : row;
      wire oldest = (k == LEAD) || (slot_valid[LEAD:(k == LEAD ? LEAD : k + 1)] == 0);
      wire newest = (k == 0) || !slot_valid[(k == 0 ? 0 : k - 1)];

      always @(*) begin
        if (LEMMAS != 0 && past_valid_reg && slot_valid[k]) begin
          l_slot_eol : assert (slot_eol[k] == col_last);
          l_slot_eof : assert (slot_eof[k] == (col_last && row == height - 1'b1));
          l_slot_range : assert (col < width && row < height);
          if (oldest) l_slot_in : assert (in_col == col && in_row == row && !in_all);
          if (newest && mode == MODE_FLUSH) begin
            l_slot_last : assert (col_last && row == height - 1'b1);
          end
          if (k == 0 && mode == MODE_FEED) begin
            l_slot_head : assert (head_col == next_col && head_row == next_row);
          end
        end
      end

      if (k > 0) begin : g_pair
        wire [DIM_W-1:0] newer_col = slot_col_reg[k-1];
        wire [DIM_W-1:0] newer_row = slot_row_reg[k-1];
        always @(*) begin
          if (LEMMAS != 0 && past_valid_reg) begin
            if (slot_valid[k] && slot_valid[k-1]) begin
              l_slot_order : assert (newer_col == next_col && newer_row == next_row);
            end
            if (slot_valid[k-1] && !slot_valid[k]) begin
              l_slot_block : assert (slot_valid[LEAD:k] == 0);
            end
            if (mode == MODE_FEED && slot_valid[k]) l_slot_fill : assert (slot_valid[k-1]);
          end
        end
      end
    end
  endgenerate

endmodule
