// Read stream slice proof harness

module rtm_dma_slice_fv #(
    parameter integer DATA_W = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              s_valid,
    input wire [DATA_W-1:0] s_data,
    input wire              m_ready,
    input wire              mark_first,
    input wire              mark_second
);

  localparam integer DEPTH = 2;
  localparam integer REF_W = 3;

  // Tracker states
  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_QUEUED = 2'd1;
  localparam [1:0] TRACK_DONE = 2'd2;

  wire              s_ready;
  wire              m_valid;
  wire [DATA_W-1:0] m_data;

  rtm_dma_slice #(
      .DATA_W(DATA_W)
  ) u_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  wire push = s_valid & s_ready;
  wire pop = m_valid & m_ready;
  wire live = rst_n & ~clear;

  // Start in reset
  reg  past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Count the beats held, one bit wider than needed
  reg [REF_W-1:0] held_reg;
  always @(posedge clk) begin
    if (!live) begin
      held_reg <= {REF_W{1'b0}};
    end else begin
      held_reg <= held_reg + {{(REF_W - 1) {1'b0}}, push} - {{(REF_W - 1) {1'b0}}, pop};
    end
  end

  // Remember the handshake of the last cycle
  reg last_live_reg;
  reg last_ready_reg;
  reg last_stalled_reg;
  reg [DATA_W-1:0] last_data_reg;
  always @(posedge clk) begin
    last_live_reg    <= live;
    last_ready_reg   <= m_ready;
    last_stalled_reg <= m_valid & ~m_ready;
    last_data_reg    <= m_data;
  end

  // Follow two arbitrary beats, the second pushed after the first
  reg [1:0] first_state_reg;
  reg [DATA_W-1:0] first_data_reg;
  reg [REF_W-1:0] first_ahead_reg;
  reg [1:0] second_state_reg;
  reg [DATA_W-1:0] second_data_reg;
  reg [REF_W-1:0] second_ahead_reg;

  wire first_take = push & mark_first & (first_state_reg == TRACK_IDLE);
  wire second_take = push & mark_second & (second_state_reg == TRACK_IDLE) &
      (first_state_reg != TRACK_IDLE);
  wire first_leave = pop & (first_state_reg == TRACK_QUEUED) & (first_ahead_reg == {REF_W{1'b0}});
  wire second_leave = pop & (second_state_reg == TRACK_QUEUED) & (second_ahead_reg == {REF_W{1'b0}});
  wire [REF_W-1:0] ahead_at_push = held_reg - {{(REF_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (!live) begin
      first_state_reg <= TRACK_IDLE;
    end else if (first_take) begin
      first_state_reg <= TRACK_QUEUED;
      first_data_reg  <= s_data;
      first_ahead_reg <= ahead_at_push;
    end else if (first_leave) begin
      first_state_reg <= TRACK_DONE;
    end else if (pop && first_state_reg == TRACK_QUEUED) begin
      first_ahead_reg <= first_ahead_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!live) begin
      second_state_reg <= TRACK_IDLE;
    end else if (second_take) begin
      second_state_reg <= TRACK_QUEUED;
      second_data_reg  <= s_data;
      second_ahead_reg <= ahead_at_push;
    end else if (second_leave) begin
      second_state_reg <= TRACK_DONE;
    end else if (pop && second_state_reg == TRACK_QUEUED) begin
      second_ahead_reg <= second_ahead_reg - 1'b1;
    end
  end

  // Check occupancy and flags
  always @(posedge clk) begin
    if (past_valid_reg) begin
      a_depth : assert (held_reg <= DEPTH);
      a_valid : assert (m_valid == (held_reg != {REF_W{1'b0}}));
      a_ready : assert (s_ready == (held_reg != DEPTH));
    end
  end

  // Check the beat on offer stays until taken, and a full slice drains behind a ready consumer
  always @(posedge clk) begin
    if (past_valid_reg && live && last_live_reg) begin
      if (last_stalled_reg) a_held : assert (m_valid && m_data == last_data_reg);
      if (last_ready_reg) a_rate : assert (s_ready);
    end
  end

  // Check each followed beat leaves at its place with its data
  always @(posedge clk) begin
    if (past_valid_reg && live) begin
      if (first_leave) a_first_data : assert (m_data == first_data_reg);
      if (second_leave) a_second_data : assert (m_data == second_data_reg);
    end
    if (past_valid_reg) begin
      if (first_state_reg == TRACK_QUEUED) a_first_held : assert (first_ahead_reg < held_reg);
      if (second_state_reg == TRACK_QUEUED) a_second_held : assert (second_ahead_reg < held_reg);
      if (second_state_reg == TRACK_QUEUED && first_state_reg == TRACK_QUEUED)
        a_order : assert (first_ahead_reg < second_ahead_reg);
    end
  end

  // Show both beats leaving, a full slice, and a beat in and out in each cycle of a full rate run
  reg [1:0] streak_reg;
  always @(posedge clk) begin
    if (!live || !(push && pop)) begin
      streak_reg <= 2'd0;
    end else if (streak_reg != 2'd3) begin
      streak_reg <= streak_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (past_valid_reg && live) begin
      c_both_out : cover (second_leave && first_state_reg == TRACK_DONE);
      c_full : cover (held_reg == DEPTH);
      c_full_pop : cover (held_reg == DEPTH && pop);
      c_streak : cover (streak_reg == 2'd3);
    end
  end

endmodule
