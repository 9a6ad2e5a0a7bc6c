// Jacobi stage row hand-off proof harness

module rtm_iter_stage_fv #(
    parameter integer LINE_W    = 8,
    parameter integer DIM_W     = 4,
    parameter integer MIN_WIDTH = 4,
    parameter integer MAX_WIDTH = 6,
    parameter integer MIN_ROWS  = 2,
    parameter integer MAX_ROWS  = 4,
    parameter integer MAX_LAG   = 20
) (
    input wire        clk,
    input wire        rst_n,
    input wire        restart,
    input wire        en_next,
    input wire        start,
    input wire [31:0] next_data,
    input wire [63:0] g_in,
    input wire        mark
);

  localparam integer FLUSH_W = 6;

  wire live = rst_n & ~restart;

  // Start in reset
  reg  past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Pick one frame size for the whole run
  (* anyconst *)reg [DIM_W-1:0] width;
  (* anyconst *)reg [DIM_W-1:0] height;
  always @(*) begin
    assume (width >= MIN_WIDTH && width <= MAX_WIDTH);
    assume (height >= MIN_ROWS && height <= MAX_ROWS);
  end

  // Keep the enable low through a reset or restart, as the chain does
  reg en_reg;
  always @(*) begin
    if (!live) assume (!en_next);
  end

  always @(posedge clk) begin
    if (!live) begin
      en_reg <= 1'b0;
    end else begin
      en_reg <= en_next;
    end
  end

  // Offer one token per enable, bubbles, then the frame without a gap, then
  // flush bubbles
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

  // Mark the followed pixel with a one and every other pixel with zero for
  // the centre proof. The centre is only moved, never computed on, so the one
  // must leave exactly at the followed place.
  reg  tok_mark_reg;
  reg  mark_given_reg;
  wire mark_next = gen_valid && mark && !mark_given_reg;
`ifdef RTM_FV_CENTRE
  wire [31:0] fed_data = {31'd0, mark_next};
`else
  wire [31:0] fed_data = next_data;
`endif

  always @(posedge clk) begin
    if (en_reg) begin
      tok_data_reg <= fed_data;
    end
  end

  always @(posedge clk) begin
    if (!live) begin
      tok_mark_reg   <= 1'b0;
      mark_given_reg <= 1'b0;
    end else if (en_reg) begin
      tok_mark_reg <= mark_next;
      if (mark_next) begin
        mark_given_reg <= 1'b1;
      end
    end
  end

  wire        out_valid;
  wire        out_eol;
  wire        out_eof;
  // Only the centre is compared, the update itself belongs to the unit test
  wire [31:0] out_data;
  wire [31:0] out_centre;
  wire [63:0] out_g;

  rtm_iter_stage #(
      .LINE_W(LINE_W),
      .DIM_W (DIM_W)
  ) u_stage (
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
      .g_in      (g_in),
      .out_valid (out_valid),
      .out_eol   (out_eol),
      .out_eof   (out_eof),
      .out_data  (out_data),
      .out_centre(out_centre),
      .out_g     (out_g)
  );

  // Track the position of the next pixel in and out
  wire             in_xfer = en_reg & tok_valid_reg;
  wire             out_xfer = en_reg & out_valid;
  reg  [DIM_W-1:0] in_col_reg;
  reg  [DIM_W-1:0] in_row_reg;
  reg              in_all_reg;
  reg  [DIM_W-1:0] out_col_reg;
  reg  [DIM_W-1:0] out_row_reg;
  reg              out_done_reg;

  always @(posedge clk) begin
    if (!live) begin
      in_col_reg   <= {DIM_W{1'b0}};
      in_row_reg   <= {DIM_W{1'b0}};
      in_all_reg   <= 1'b0;
      out_col_reg  <= {DIM_W{1'b0}};
      out_row_reg  <= {DIM_W{1'b0}};
      out_done_reg <= 1'b0;
    end else begin
      if (in_xfer) begin
        if (tok_eol_reg) begin
          in_col_reg <= {DIM_W{1'b0}};
          in_row_reg <= in_row_reg + 1'b1;
          in_all_reg <= tok_eof_reg;
        end else begin
          in_col_reg <= in_col_reg + 1'b1;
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

  // Count flush enables after the frame has entered
  reg [FLUSH_W-1:0] flush_reg;
  always @(posedge clk) begin
    if (!live || !in_all_reg) begin
      flush_reg <= {FLUSH_W{1'b0}};
    end else if (en_reg && flush_reg != {FLUSH_W{1'b1}}) begin
      flush_reg <= flush_reg + 1'b1;
    end
  end

  // Follow one arbitrary pixel from input to output
  reg             track_taken_reg;
  reg [DIM_W-1:0] track_col_reg;
  reg [DIM_W-1:0] track_row_reg;

  always @(posedge clk) begin
    if (!live) begin
      track_taken_reg <= 1'b0;
    end else if (in_xfer && tok_mark_reg) begin
      track_taken_reg <= 1'b1;
      track_col_reg   <= in_col_reg;
      track_row_reg   <= in_row_reg;
    end
  end

  wire track_out = out_xfer && track_taken_reg && (out_col_reg == track_col_reg) &&
      (out_row_reg == track_row_reg) && !out_done_reg;

  // Check rows leave in order, each once
  always @(posedge clk) begin
    if (past_valid_reg && live && out_xfer) begin
      a_out_row_length : assert (out_eol == (out_col_reg == width - 1'b1));
      if (out_eol) a_out_frame_length : assert (out_eof == (out_row_reg == height - 1'b1));
      a_out_once : assert (!out_done_reg);
      a_out_after_below :
      assert (in_all_reg || (in_row_reg > out_row_reg + 1'b1) ||
              ((in_row_reg == out_row_reg + 1'b1) &&
               ({1'b0, in_col_reg} > {1'b0, out_col_reg} + 1'b1)));
      if (out_row_reg == height - 1'b1) a_out_last_row : assert (in_all_reg);
    end
  end

  // Check every pixel has left a bounded number of flush enables after the
  // frame, taking a stage pipeline of at most MAX_LAG enables
  always @(posedge clk) begin
    if (past_valid_reg && live && flush_reg > width + 1'b1 + MAX_LAG) begin
      a_flushed : assert (out_done_reg);
    end
  end

`ifdef RTM_FV_CENTRE
  // Check the marked pixel leaves at its own place and nowhere else
  always @(posedge clk) begin
    if (past_valid_reg && live && out_xfer && !out_done_reg) begin
      a_centre : assert (out_centre == {31'd0, track_out});
    end
  end
`endif

  // Show a whole frame leaving
  always @(posedge clk) begin
    if (past_valid_reg && live) begin
      c_frame_out : cover (out_xfer && out_eof);
      c_tracked_out : cover (track_out && track_row_reg == height - 1'b1);
    end
  end

endmodule
