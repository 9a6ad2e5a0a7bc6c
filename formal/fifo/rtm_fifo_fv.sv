// FIFO proof harness

module rtm_fifo_fv #(
    parameter integer USE_RAM = 0,
    parameter integer DATA_W  = 8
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

  localparam integer DEPTH = 4;
  localparam integer CNT_W = 3;
  localparam integer REF_W = CNT_W + 1;
  localparam integer WAIT_MAX = (USE_RAM != 0) ? 2 : 0;

  // Tracker states
  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_QUEUED = 2'd1;
  localparam [1:0] TRACK_DONE = 2'd2;

  wire              s_ready;
  wire              m_valid;
  wire [DATA_W-1:0] m_data;
  wire [ CNT_W-1:0] count;

  rtm_fifo #(
      .DATA_W (DATA_W),
      .DEPTH  (DEPTH),
      .CNT_W  (CNT_W),
      .USE_RAM(USE_RAM)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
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

  // Count the words held, one bit wider than the design
  reg [REF_W-1:0] held_reg;
  always @(posedge clk) begin
    if (!live) begin
      held_reg <= {REF_W{1'b0}};
    end else begin
      held_reg <= held_reg + {{(REF_W - 1) {1'b0}}, push} - {{(REF_W - 1) {1'b0}}, pop};
    end
  end

  // Count cycles the head is held back
  reg [1:0] wait_reg;
  always @(posedge clk) begin
    if (!live || m_valid || held_reg == {REF_W{1'b0}}) begin
      wait_reg <= 2'd0;
    end else if (wait_reg != 2'd3) begin
      wait_reg <= wait_reg + 2'd1;
    end
  end

  // Follow two arbitrary words, the second pushed after the first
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
      a_count : assert (count == held_reg[CNT_W-1:0] && held_reg <= DEPTH);
      a_full_not_ready : assert (held_reg != DEPTH || !s_ready);
      a_room_ready : assert (held_reg == DEPTH || s_ready);
      a_empty_not_valid : assert (held_reg != {REF_W{1'b0}} || !m_valid);
      a_head_shown : assert (wait_reg <= WAIT_MAX);
    end
  end

  // Check each followed word leaves at its place with its data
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

  // Show that both words can leave
  always @(posedge clk) begin
    if (past_valid_reg && live) begin
      c_both_out : cover (second_leave && first_state_reg == TRACK_DONE);
      c_full : cover (held_reg == DEPTH);
    end
  end

endmodule
