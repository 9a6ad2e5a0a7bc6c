// Two-pixel unpack proof harness

module rtm_unpack_two_fv #(
    parameter integer PIX_W  = 8,
    parameter integer BEAT_W = 32,
    parameter integer DIM_W  = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              s_beat_valid,
    input wire [BEAT_W-1:0] s_beat_data,
    input wire              s_beat_eof,
    input wire              m_pix_ready
);

  localparam integer PPB = BEAT_W / PIX_W;
  localparam integer LANE_W = $clog2(PPB);
  localparam integer MAX_WIDTH = 11;

  wire live = rst_n & ~clear;

  // Start in reset
  reg past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Pick one row width for the whole run
  (* anyconst *) reg [DIM_W-1:0] width;
  always @(*) begin
    assume (width >= 1 && width <= MAX_WIDTH);
  end

  wire [DIM_W-1:0] beats_per_row = (width + PPB - 1) >> LANE_W;

  wire                 s_beat_ready;
  wire                 s_beat_eol;
  wire                 m_pix_valid;
  wire [2*PIX_W-1:0]   m_pix_data;
  wire                 m_pix_two;
  wire                 m_pix_eol;
  wire                 m_pix_eof;

  rtm_unpack #(
      .PIX_W (PIX_W),
      .BEAT_W(BEAT_W),
      .DIM_W (DIM_W),
      .TWO   (1)
  ) u_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .row_pixels  (width),
      .s_beat_valid(s_beat_valid),
      .s_beat_ready(s_beat_ready),
      .s_beat_data (s_beat_data),
      .s_beat_eol  (s_beat_eol),
      .s_beat_eof  (s_beat_eof),
      .m_pix_valid (m_pix_valid),
      .m_pix_ready (m_pix_ready),
      .m_pix_data  (m_pix_data),
      .m_pix_two   (m_pix_two),
      .m_pix_eol   (m_pix_eol),
      .m_pix_eof   (m_pix_eof)
  );

  // Place the beat row end from the width and hold beats until taken
  reg  [DIM_W-1:0] in_beat_reg;
  wire             beat_xfer = s_beat_valid & s_beat_ready;
  assign s_beat_eol = (in_beat_reg == beats_per_row - 1'b1);

  always @(posedge clk) begin
    if (!live) begin
      in_beat_reg <= {DIM_W{1'b0}};
    end else if (beat_xfer) begin
      in_beat_reg <= s_beat_eol ? {DIM_W{1'b0}} : in_beat_reg + 1'b1;
    end
  end

  reg              beat_stall_reg;
  reg [BEAT_W-1:0] beat_data_reg;
  reg              beat_eof_reg;

  always @(posedge clk) begin
    beat_stall_reg <= live & s_beat_valid & ~s_beat_ready;
    beat_data_reg  <= s_beat_data;
    beat_eof_reg   <= s_beat_eof;
  end

  always @(*) begin
    if (beat_stall_reg && live) begin
      assume (s_beat_valid && s_beat_data == beat_data_reg && s_beat_eof == beat_eof_reg);
    end
    if (s_beat_eof) assume (s_beat_eol);
  end

  // Reference: the beat in hand, its next lane and the row column
  reg  [BEAT_W-1:0] ref_beat_reg;
  reg               ref_eof_reg;
  reg               ref_held_reg;
  reg  [LANE_W-1:0] ref_lane_reg;
  reg  [ DIM_W-1:0] ref_col_reg;

  wire              pix_xfer = m_pix_valid & m_pix_ready;
  wire [ DIM_W-1:0] ref_left = width - ref_col_reg;
  wire              ref_two = (ref_left >= 2);
  wire              ref_eol = (ref_left <= 2);
  wire              ref_beat_end = ref_eol || ({1'b0, ref_lane_reg} + 2'd2 >= PPB);
  wire [ BEAT_W-1:0] ref_shift = ref_beat_reg >> (ref_lane_reg * PIX_W);
  wire [  PIX_W-1:0] ref_low = ref_shift[PIX_W-1:0];
  wire [  PIX_W-1:0] ref_high = ref_two ? ref_shift[2*PIX_W-1:PIX_W] : {PIX_W{1'b0}};

  always @(posedge clk) begin
    if (!live) begin
      ref_held_reg <= 1'b0;
      ref_lane_reg <= {LANE_W{1'b0}};
      ref_col_reg  <= {DIM_W{1'b0}};
    end else begin
      if (beat_xfer) begin
        ref_beat_reg <= s_beat_data;
        ref_eof_reg  <= s_beat_eof;
        ref_held_reg <= 1'b1;
      end else if (pix_xfer && ref_beat_end) begin
        ref_held_reg <= 1'b0;
      end
      if (pix_xfer) begin
        ref_lane_reg <= ref_beat_end ? {LANE_W{1'b0}} : ref_lane_reg + 2'd2;
        ref_col_reg  <= ref_eol ? {DIM_W{1'b0}} : ref_col_reg + 2'd2;
      end
    end
  end

  // Remember a stalled output
  reg               out_stall_reg;
  reg [2*PIX_W+2:0] out_reg;

  always @(posedge clk) begin
    out_stall_reg <= live & m_pix_valid & ~m_pix_ready;
    out_reg       <= {m_pix_data, m_pix_two, m_pix_eol, m_pix_eof};
  end

  // Check every transfer against the reference, the hold under backpressure and the rate
  always @(*) begin
    if (past_valid_reg && live) begin
      a_valid : assert (m_pix_valid == ref_held_reg);
      if (m_pix_valid) begin
        a_data : assert (m_pix_data == {ref_high, ref_low});
        a_two : assert (m_pix_two == ref_two);
        a_eol : assert (m_pix_eol == ref_eol);
        a_eof : assert (m_pix_eof == (ref_eol && ref_eof_reg));
      end
      if (out_stall_reg) begin
        a_held : assert (m_pix_valid && {m_pix_data, m_pix_two, m_pix_eol, m_pix_eof} == out_reg);
      end
      a_rate : assert (!(pix_xfer && ref_beat_end) || s_beat_ready);
      a_even_lane : assert (!ref_lane_reg[0]);
    end
  end

  // Show a pair, a lone pixel at an odd row end and a frame end
  always @(*) begin
    if (past_valid_reg && live) begin
      c_pair_eol : cover (pix_xfer && m_pix_two && m_pix_eol && width == 4'd6);
      c_odd_eol : cover (pix_xfer && !m_pix_two && m_pix_eol && width == 4'd7);
      c_eof : cover (pix_xfer && m_pix_eof && width == 4'd9);
      c_back_to_back : cover (pix_xfer && ref_beat_end && beat_xfer && !m_pix_eol);
    end
  end

endmodule
