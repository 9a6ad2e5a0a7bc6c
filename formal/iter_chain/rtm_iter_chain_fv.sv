// Two chained Jacobi stages, row hand-off proof harness

module rtm_iter_chain_fv #(
    parameter integer LINE_W     = 8,
    parameter integer DIM_W      = 4,
    parameter integer MIN_WIDTH  = 4,
    parameter integer MAX_WIDTH  = 8,
    parameter integer MIN_ROWS   = 2,
    parameter integer MAX_ROWS   = 3,
    parameter integer MAX_LAG    = 20,
    parameter integer STALLS     = 1,
    parameter integer MIN_STALLS = 16,
    parameter integer MARK_DATA  = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        restart,
    input wire        en_next,
    input wire        start,
    input wire [31:0] next_data,
    input wire [63:0] g_first,
    input wire [63:0] g_second,
    input wire        mark,
    input wire [2*DIM_W-1:0] size
);

  localparam integer FLUSH_W = 7;

  wire live = rst_n & ~restart;

  // Start in reset
  reg  past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Pick one frame size for the whole run
  reg [2*DIM_W-1:0] size_reg;
  wire [DIM_W-1:0] width = size[DIM_W-1:0];
  wire [DIM_W-1:0] height = size[2*DIM_W-1:DIM_W];
  always @(posedge clk) size_reg <= size;
  always @(*) begin
    if (past_valid_reg) assume (size == size_reg);
    assume (width >= MIN_WIDTH && width <= MAX_WIDTH);
    assume (height >= MIN_ROWS && height <= MAX_ROWS);
  end

  // Keep the enable low through a reset or restart, as the chain does. The
  // stages hold every register while it is low, so a run without stalls
  // reaches a whole frame in fewer steps.
  reg en_reg;
  always @(*) begin
    if (!live) assume (!en_next);
    if (STALLS == 0 && live) assume (en_next);
  end

  always @(posedge clk) begin
    if (!live) begin
      en_reg <= 1'b0;
    end else begin
      en_reg <= en_next;
    end
  end

  // Feed the first stage as the chain head does: bubbles, then the frame
  // with one pixel on every enable, then flush bubbles
  reg              tok_valid_reg;
  reg              tok_eol_reg;
  reg              tok_eof_reg;
  reg  [     31:0] tok_data_reg;
  reg              started_reg;
  reg              given_reg;
  reg  [DIM_W-1:0] gen_col_reg;
  reg  [DIM_W-1:0] gen_row_reg;

  wire             gen_eol = (gen_col_reg == width - 1'b1);
  wire             gen_eof = gen_eol && (gen_row_reg == height - 1'b1);
  wire             gen_valid = !given_reg && (started_reg || start);

  always @(posedge clk) begin
    if (!live) begin
      tok_valid_reg <= 1'b0;
      tok_eol_reg   <= 1'b0;
      tok_eof_reg   <= 1'b0;
      started_reg   <= 1'b0;
      given_reg     <= 1'b0;
      gen_col_reg   <= {DIM_W{1'b0}};
      gen_row_reg   <= {DIM_W{1'b0}};
    end else if (en_reg) begin
      tok_valid_reg <= gen_valid;
      tok_eol_reg   <= gen_valid && gen_eol;
      tok_eof_reg   <= gen_valid && gen_eof;
      if (gen_valid) begin
        started_reg <= 1'b1;
        given_reg   <= gen_eof;
        gen_col_reg <= gen_eol ? {DIM_W{1'b0}} : gen_col_reg + 1'b1;
        gen_row_reg <= gen_eol ? gen_row_reg + 1'b1 : gen_row_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (en_reg) begin
      tok_data_reg <= next_data;
    end
  end

  // Chain the stages, the second taking the rows of the first
  wire        hand_valid;
  wire        hand_eol;
  wire        hand_eof;
  wire [31:0] hand_data;
  // The centre and record of the first stage are not handed on
  wire [31:0] first_centre;
  wire [63:0] first_g;

  rtm_iter_stage #(
      .LINE_W(LINE_W),
      .DIM_W (DIM_W)
  ) u_first (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (restart),
      .en_next   (en_next),
      .width     (width),
      .height    (height),
      .in_valid  (tok_valid_reg),
      .in_eol    (tok_eol_reg),
      .in_eof    (tok_eof_reg),
      .in_data   (tok_data_reg),
      .g_in      (g_first),
      .out_valid (hand_valid),
      .out_eol   (hand_eol),
      .out_eof   (hand_eof),
      .out_data  (hand_data),
      .out_centre(first_centre),
      .out_g     (first_g)
  );

  wire        out_valid;
  wire        out_eol;
  wire        out_eof;
  // Only the centre is compared, the update belongs to the unit test
  wire [31:0] out_data;
  wire [31:0] out_centre;
  wire [63:0] out_g;

  rtm_iter_stage #(
      .LINE_W(LINE_W),
      .DIM_W (DIM_W)
  ) u_second (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (restart),
      .en_next   (en_next),
      .width     (width),
      .height    (height),
      .in_valid  (hand_valid),
      .in_eol    (hand_eol),
      .in_eof    (hand_eof),
      .in_data   (hand_data),
      .g_in      (g_second),
      .out_valid (out_valid),
      .out_eol   (out_eol),
      .out_eof   (out_eof),
      .out_data  (out_data),
      .out_centre(out_centre),
      .out_g     (out_g)
  );

  // Track the position of the next pixel in, handed over and out
  wire             in_xfer = en_reg & tok_valid_reg;
  wire             hand_xfer = en_reg & hand_valid;
  wire             out_xfer = en_reg & out_valid;
  reg              in_all_reg;
  reg  [DIM_W-1:0] hand_col_reg;
  reg  [DIM_W-1:0] hand_row_reg;
  reg              hand_all_reg;
  reg  [DIM_W-1:0] out_col_reg;
  reg  [DIM_W-1:0] out_row_reg;
  reg              out_done_reg;

  always @(posedge clk) begin
    if (!live) begin
      in_all_reg   <= 1'b0;
      hand_col_reg <= {DIM_W{1'b0}};
      hand_row_reg <= {DIM_W{1'b0}};
      hand_all_reg <= 1'b0;
      out_col_reg  <= {DIM_W{1'b0}};
      out_row_reg  <= {DIM_W{1'b0}};
      out_done_reg <= 1'b0;
    end else begin
      if (in_xfer && tok_eof_reg) begin
        in_all_reg <= 1'b1;
      end
      if (hand_xfer) begin
        if (hand_eol) begin
          hand_col_reg <= {DIM_W{1'b0}};
          hand_row_reg <= hand_row_reg + 1'b1;
          hand_all_reg <= hand_eof;
        end else begin
          hand_col_reg <= hand_col_reg + 1'b1;
        end
      end
      if (out_xfer) begin
        if (out_eol) begin
          out_col_reg  <= {DIM_W{1'b0}};
          out_row_reg  <= out_row_reg + 1'b1;
          out_done_reg <= out_eof;
        end else begin
          out_col_reg <= out_col_reg + 1'b1;
        end
      end
    end
  end

  // Count flush enables after the frame has entered the first stage
  reg [FLUSH_W-1:0] flush_reg;
  always @(posedge clk) begin
    if (!live || !in_all_reg) begin
      flush_reg <= {FLUSH_W{1'b0}};
    end else if (en_reg && flush_reg != {FLUSH_W{1'b1}}) begin
      flush_reg <= flush_reg + 1'b1;
    end
  end

  // Follow one arbitrary pixel of this pass across the hand-off
  reg             track_taken_reg;
  reg [DIM_W-1:0] track_col_reg;
  reg [DIM_W-1:0] track_row_reg;
  reg [     31:0] track_data_reg;

  always @(posedge clk) begin
    if (!live) begin
      track_taken_reg <= 1'b0;
    end else if (hand_xfer && mark && !track_taken_reg && !hand_all_reg) begin
      track_taken_reg <= 1'b1;
      track_col_reg   <= hand_col_reg;
      track_row_reg   <= hand_row_reg;
      track_data_reg  <= hand_data;
    end
  end

  wire track_out = out_xfer && track_taken_reg && (out_col_reg == track_col_reg) &&
      (out_row_reg == track_row_reg) && !out_done_reg;

  // Mark the followed pixel with a one and every other value at the hand-off
  // with zero, as the stage proof does. The second stage only moves the
  // centre, so the one must leave exactly at the followed place.
  wire hand_mark = hand_xfer && mark && !track_taken_reg && !hand_all_reg;

  generate
    if (MARK_DATA != 0) begin : g_mark
      always @(*) begin
        assume (hand_data == {31'd0, hand_mark});
        if (past_valid_reg && live && out_xfer && !out_done_reg) begin
          a_centre_only : assert (out_centre == {31'd0, track_out});
        end
      end
    end
  endgenerate

  // Check the first stage hands over whole rows, once each
  always @(*) begin
    if (past_valid_reg && live && hand_xfer) begin
      a_hand_row_length : assert (hand_eol == (hand_col_reg == width - 1'b1));
      if (hand_eol) a_hand_frame_length : assert (hand_eof == (hand_row_reg == height - 1'b1));
      a_hand_once : assert (!hand_all_reg);
    end
  end

  // Check the second stage emits rows in order, each once, only after the
  // first stage has handed over the row below
  always @(*) begin
    if (past_valid_reg && live && out_xfer) begin
      a_out_row_length : assert (out_eol == (out_col_reg == width - 1'b1));
      if (out_eol) a_out_frame_length : assert (out_eof == (out_row_reg == height - 1'b1));
      a_out_once : assert (!out_done_reg);
      a_out_after_below :
      assert (hand_all_reg || (hand_row_reg > out_row_reg + 1'b1) ||
              ((hand_row_reg == out_row_reg + 1'b1) &&
               ({1'b0, hand_col_reg} > {1'b0, out_col_reg} + 1'b1)));
      if (out_row_reg == height - 1'b1) a_out_last_row : assert (hand_all_reg);
    end
  end

  // Check the second stage centres each pixel on the value the first stage
  // handed over for it in this pass
  always @(*) begin
    if (past_valid_reg && live && track_out) begin
      a_centre : assert (out_centre == track_data_reg);
    end
  end

  // Check both stages have emitted the frame a bounded number of flush
  // enables after it entered, two stage lags of at most MAX_LAG enables
  wire [FLUSH_W:0] flush_bound = {{(FLUSH_W - DIM_W) {1'b0}}, width, 1'b0} + 2 + 2 * MAX_LAG;

  always @(*) begin
    if (past_valid_reg && live && {1'b0, flush_reg} > flush_bound) begin
      a_flushed : assert (out_done_reg);
    end
  end

  // Count stall clocks while the frame is in the stages
  localparam integer STALL_W = 5;
  reg [STALL_W-1:0] stalls_reg;
  always @(posedge clk) begin
    if (!live) begin
      stalls_reg <= {STALL_W{1'b0}};
    end else if (started_reg && !out_done_reg && !en_reg && stalls_reg != {STALL_W{1'b1}}) begin
      stalls_reg <= stalls_reg + 1'b1;
    end
  end

  // Show a whole frame leaving and the followed pixel arriving on the last row
  always @(*) begin
    if (past_valid_reg && live) begin
      c_frame_out : cover (out_xfer && out_eof);
      c_tracked_out : cover (track_out && track_row_reg == height - 1'b1);
    end
  end

  // Show the same with stalls while the frame is in flight
  generate
    if (STALLS != 0) begin : g_stall_cover
      always @(*) begin
        if (past_valid_reg && live) begin
          c_frame_out_stalled : cover (out_xfer && out_eof && stalls_reg >= MIN_STALLS);
          c_tracked_out_stalled :
          cover (track_out && track_row_reg == height - 1'b1 && stalls_reg >= MIN_STALLS);
        end
      end
    end
  endgenerate

endmodule
