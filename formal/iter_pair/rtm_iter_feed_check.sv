// Stage stream checker of a solver chain

module rtm_iter_feed_check #(
    parameter integer STAGES  = 2,
    parameter integer DIM_W   = 12,
    parameter integer STREAMS = 1,
    parameter integer OUTPUTS = 1,
    parameter integer ROUTE   = 0,
    parameter integer LINE_W  = 10
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   restart,
    input wire                   advance_reg,
    input wire                   advance_next,
    input wire                   start,
    input wire [      DIM_W-1:0] cfg_width,
    input wire [      DIM_W-1:0] cfg_height,
    input wire [      DIM_W-1:0] width,
    input wire [      DIM_W-1:0] height,
    input wire [      DIM_W-1:0] first_col,
    input wire [       STAGES:0] chain_valid,
    input wire [       STAGES:0] chain_eol,
    input wire [       STAGES:0] chain_eof,
    input wire [            7:0] first_data,
    input wire [            7:0] first_centre
);

  wire live = rst_n & ~restart;

  // Match the place code of the harness
  function automatic [7:0] place;
    input [DIM_W-1:0] col;
    input [DIM_W-1:0] row;
    begin
      place = {row[3:0], col[3:0]};
    end
  endfunction

  // Keep the last clock's enable and first stage input
  reg past_live_reg;
  reg past_en_reg;
  reg past_valid_reg;
  reg past_eol_reg;
  reg past_eof_reg;
  reg [7:0] past_data_reg;

  always @(posedge clk) begin
    past_live_reg  <= live;
    past_en_reg    <= advance_reg;
    past_valid_reg <= chain_valid[0];
    past_eol_reg   <= chain_eol[0];
    past_eof_reg   <= chain_eof[0];
    past_data_reg  <= first_data;
  end

  // Take the size at the first enable after a restart
  reg seen_en_reg;
  reg [DIM_W-1:0] seen_width_reg;
  reg [DIM_W-1:0] seen_height_reg;

  always @(posedge clk) begin
    if (!live) begin
      seen_en_reg <= 1'b0;
    end else if (advance_reg && !seen_en_reg) begin
      seen_en_reg     <= 1'b1;
      seen_width_reg  <= width;
      seen_height_reg <= height;
    end
  end

  // Follow the position of the next pixel at each stage boundary, 0 at the
  // input of the first stage and k at the output of stage k - 1
  reg [DIM_W-1:0] col_reg[0:STAGES];
  reg [DIM_W-1:0] row_reg[0:STAGES];
  reg [STAGES:0] started_reg;
  reg [STAGES:0] all_reg;

  integer point;

  always @(posedge clk) begin
    for (point = 0; point <= STAGES; point = point + 1) begin
      if (!live) begin
        col_reg[point]     <= {DIM_W{1'b0}};
        row_reg[point]     <= {DIM_W{1'b0}};
        started_reg[point] <= 1'b0;
        all_reg[point]     <= 1'b0;
      end else if (advance_reg && chain_valid[point]) begin
        started_reg[point] <= 1'b1;
        if (chain_eol[point]) begin
          col_reg[point] <= {DIM_W{1'b0}};
          row_reg[point] <= row_reg[point] + 1'b1;
          all_reg[point] <= chain_eof[point];
        end else begin
          col_reg[point] <= col_reg[point] + 1'b1;
        end
      end
    end
  end

  // Check the first stage's input against the feed that the stage and
  // chain proofs assume. The enable stays low through a restart, the chain
  // starts before its first enable and on a size that fits the line buffers,
  // and the size holds from the first enable on. A reset clears the enable
  // register of every stage and overrides a start, whatever they then are.
  always @(*) begin
    if (rst_n && restart) begin
      a_en_restart : assert (!advance_next);
    end
    if (live && (seen_en_reg || advance_reg)) begin
      a_start_first : assert (!start);
    end
    if (rst_n && start) begin
      a_start_range : assert (cfg_width != 0 && cfg_width <= LINE_W && cfg_height != 0);
    end
    if (live && seen_en_reg) begin
      a_size_held : assert (width == seen_width_reg && height == seen_height_reg);
      a_size_range : assert (width != 0 && width <= LINE_W && height != 0);
    end
  end

  // Check the input changes only after an enable, and is empty after a
  // reset or restart. The pair's start tasks leave the stream checks out
  // (STREAMS = 0), because the chain proof of the feed covers them.
  always @(*) begin
    if (STREAMS != 0 && rst_n && !past_live_reg) begin
      a_in_cleared : assert (!chain_valid[0]);
    end
    if (STREAMS != 0 && past_live_reg && live && !past_en_reg) begin
      a_in_held : assert (chain_valid[0] == past_valid_reg && chain_eol[0] == past_eol_reg &&
                          chain_eof[0] == past_eof_reg);
      if (ROUTE != 0) begin
        a_in_data_held : assert (first_data == past_data_reg);
      end
    end
  end

  // Check the input offers the frame on consecutive enables once it has
  // started, and nothing after it
  always @(*) begin
    if (STREAMS != 0 && live && advance_reg) begin
      if (started_reg[0] && !all_reg[0]) begin
        a_in_gapless : assert (chain_valid[0]);
      end
      if (all_reg[0]) begin
        a_in_once : assert (!chain_valid[0]);
      end
    end
  end

  // Check the row flags at every boundary, and that each stage emits a pixel
  // only after it has taken the pixel below and to the right of it, and its
  // last row only after the whole frame. A harness that cuts the stages out
  // checks the first stage's input only.
  genvar k;
  generate
    for (k = 0; k <= (OUTPUTS != 0 ? STAGES : 0) && STREAMS != 0; k = k + 1) begin : g_point
      wire xfer = live && advance_reg && chain_valid[k];
      wire col_last = (col_reg[k] == width - 1'b1);
      wire row_last = (row_reg[k] == height - 1'b1);

      always @(*) begin
        if (xfer) begin
          a_row_length : assert (chain_eol[k] == col_last);
          a_frame_length : assert (chain_eof[k] == (col_last && row_last));
          a_once : assert (!all_reg[k]);
        end
      end

      if (k > 0) begin : g_after
        always @(*) begin
          if (xfer) begin
            a_after_below :
            assert (all_reg[k-1] || (row_reg[k-1] > row_reg[k] + 1'b1) ||
                    ((row_reg[k-1] == row_reg[k] + 1'b1) &&
                     ({1'b0, col_reg[k-1]} > {1'b0, col_reg[k]} + 1'b1)));
            if (row_last) begin
              a_last_row : assert (all_reg[k-1]);
            end
          end
        end
      end
    end
  endgenerate

  // Check, on the place codes of the route tasks, that the first stage takes
  // the du of its own frame column and centres each output on it
  always @(*) begin
    if (ROUTE != 0 && OUTPUTS != 0 && live && advance_reg) begin
      if (chain_valid[0]) begin
        a_in_place : assert (first_data == place(col_reg[0] + first_col, row_reg[0]));
      end
      if (chain_valid[1]) begin
        a_centre_place : assert (first_centre == place(col_reg[1] + first_col, row_reg[1]));
      end
    end
  end

endmodule
