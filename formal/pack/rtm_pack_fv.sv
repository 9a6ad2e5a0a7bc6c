// Pack and unpack proof harness

module rtm_pack_fv #(
    parameter integer PIX_W  = 64,
    parameter integer BEAT_W = 256,
    parameter integer DIM_W  = 4
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    // Beats into the chain
    input wire              s_beat_valid,
    input wire [BEAT_W-1:0] s_beat_data,
    input wire              s_beat_eof,
    input wire              m_beat_ready,
    input wire              mark,
    // Pixels into the lone pack
    input wire              s_pix_valid,
    input wire [ PIX_W-1:0] s_pix_data,
    input wire              s_pix_eof,
    input wire              lone_beat_ready,
    // Beats into the lone unpack
    input wire              lone_in_valid,
    input wire [BEAT_W-1:0] lone_in_data,
    input wire              lone_in_eof,
    input wire              lone_pix_ready
);

  localparam integer PPB = BEAT_W / PIX_W;
  localparam integer LANE_W = $clog2(PPB);
  localparam integer MAX_WIDTH = 12;
  localparam integer FLIGHT_W = 3;

  // Tracker states
  localparam [1:0] TRACK_IDLE = 2'd0;
  localparam [1:0] TRACK_QUEUED = 2'd1;
  localparam [1:0] TRACK_DONE = 2'd2;

  wire live = rst_n & ~clear;

  // Start in reset
  reg  past_valid_reg = 1'b0;
  always @(posedge clk) past_valid_reg <= 1'b1;
  always @(*) begin
    if (!past_valid_reg) assume (!rst_n);
  end

  // Pick one row width for the whole run
  (* anyconst *) reg [DIM_W-1:0] width;
  always @(*) begin
    assume (width >= 1 && width <= MAX_WIDTH);
  end

  wire [ DIM_W-1:0] beats_per_row = (width + PPB - 1) >> LANE_W;
  wire [ DIM_W-1:0] last_lanes = width - ((beats_per_row - 1'b1) << LANE_W);

  // Chain under test
  wire              s_beat_ready;
  wire              s_beat_eol;
  wire              mid_valid;
  wire              mid_ready;
  wire [ PIX_W-1:0] mid_data;
  wire              mid_eol;
  wire              mid_eof;
  wire              m_beat_valid;
  wire [BEAT_W-1:0] m_beat_data;
  wire              m_beat_eol;
  wire              m_beat_eof;

  rtm_unpack #(
      .PIX_W (PIX_W),
      .BEAT_W(BEAT_W),
      .DIM_W (DIM_W)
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
      .m_pix_valid (mid_valid),
      .m_pix_ready (mid_ready),
      .m_pix_data  (mid_data),
      .m_pix_eol   (mid_eol),
      .m_pix_eof   (mid_eof)
  );

  rtm_pack #(
      .PIX_W (PIX_W),
      .BEAT_W(BEAT_W)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .s_pix_valid (mid_valid),
      .s_pix_ready (mid_ready),
      .s_pix_data  (mid_data),
      .s_pix_eol   (mid_eol),
      .s_pix_eof   (mid_eof),
      .m_beat_valid(m_beat_valid),
      .m_beat_ready(m_beat_ready),
      .m_beat_data (m_beat_data),
      .m_beat_eol  (m_beat_eol),
      .m_beat_eof  (m_beat_eof)
  );

  // Lone units for the handshake under a free ready
  wire              lone_pix_ready_in;
  wire              lone_beat_valid;
  wire [BEAT_W-1:0] lone_beat_data;
  wire              lone_beat_eol;
  wire              lone_beat_eof;
  wire              lone_pix_valid;
  wire [ PIX_W-1:0] lone_pix_data;
  wire              lone_pix_eol;
  wire              lone_pix_eof;
  wire              lone_unpack_ready;
  wire              s_pix_eol;
  wire              lone_in_eol;

  rtm_pack #(
      .PIX_W (PIX_W),
      .BEAT_W(BEAT_W)
  ) u_lone_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .s_pix_valid (s_pix_valid),
      .s_pix_ready (lone_pix_ready_in),
      .s_pix_data  (s_pix_data),
      .s_pix_eol   (s_pix_eol),
      .s_pix_eof   (s_pix_eof),
      .m_beat_valid(lone_beat_valid),
      .m_beat_ready(lone_beat_ready),
      .m_beat_data (lone_beat_data),
      .m_beat_eol  (lone_beat_eol),
      .m_beat_eof  (lone_beat_eof)
  );

  rtm_unpack #(
      .PIX_W (PIX_W),
      .BEAT_W(BEAT_W),
      .DIM_W (DIM_W)
  ) u_lone_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .row_pixels  (width),
      .s_beat_valid(lone_in_valid),
      .s_beat_ready(lone_unpack_ready),
      .s_beat_data (lone_in_data),
      .s_beat_eol  (lone_in_eol),
      .s_beat_eof  (lone_in_eof),
      .m_pix_valid (lone_pix_valid),
      .m_pix_ready (lone_pix_ready),
      .m_pix_data  (lone_pix_data),
      .m_pix_eol   (lone_pix_eol),
      .m_pix_eof   (lone_pix_eof)
  );

  // Place the beat row end from the width
  reg  [DIM_W-1:0] in_beat_reg;
  wire             in_xfer = s_beat_valid & s_beat_ready;
  assign s_beat_eol = (in_beat_reg == beats_per_row - 1'b1);

  always @(posedge clk) begin
    if (!live) begin
      in_beat_reg <= {DIM_W{1'b0}};
    end else if (in_xfer) begin
      in_beat_reg <= s_beat_eol ? {DIM_W{1'b0}} : in_beat_reg + 1'b1;
    end
  end

  // Hold beats into the chain until taken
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

  // Feed the lone unpack the same way
  reg  [DIM_W-1:0] lone_in_beat_reg;
  wire             lone_in_xfer = lone_in_valid & lone_unpack_ready;
  assign lone_in_eol = (lone_in_beat_reg == beats_per_row - 1'b1);

  always @(posedge clk) begin
    if (!live) begin
      lone_in_beat_reg <= {DIM_W{1'b0}};
    end else if (lone_in_xfer) begin
      lone_in_beat_reg <= lone_in_eol ? {DIM_W{1'b0}} : lone_in_beat_reg + 1'b1;
    end
  end

  reg              lone_in_stall_reg;
  reg [BEAT_W-1:0] lone_in_data_reg;
  reg              lone_in_eof_reg;
  always @(posedge clk) begin
    lone_in_stall_reg <= live & lone_in_valid & ~lone_unpack_ready;
    lone_in_data_reg  <= lone_in_data;
    lone_in_eof_reg   <= lone_in_eof;
  end

  always @(*) begin
    if (lone_in_stall_reg && live) begin
      assume (lone_in_valid && lone_in_data == lone_in_data_reg && lone_in_eof == lone_in_eof_reg);
    end
    if (lone_in_eof) assume (lone_in_eol);
  end

  // Place the pixel row end of the lone pack from the width
  reg  [DIM_W-1:0] pix_col_reg;
  wire             pix_xfer = s_pix_valid & lone_pix_ready_in;
  assign s_pix_eol = (pix_col_reg == width - 1'b1);

  always @(posedge clk) begin
    if (!live) begin
      pix_col_reg <= {DIM_W{1'b0}};
    end else if (pix_xfer) begin
      pix_col_reg <= s_pix_eol ? {DIM_W{1'b0}} : pix_col_reg + 1'b1;
    end
  end

  reg             pix_stall_reg;
  reg [PIX_W-1:0] pix_data_reg;
  reg             pix_eof_reg;
  always @(posedge clk) begin
    pix_stall_reg <= live & s_pix_valid & ~lone_pix_ready_in;
    pix_data_reg  <= s_pix_data;
    pix_eof_reg   <= s_pix_eof;
  end

  always @(*) begin
    if (pix_stall_reg && live) begin
      assume (s_pix_valid && s_pix_data == pix_data_reg && s_pix_eof == pix_eof_reg);
    end
    if (s_pix_eof) assume (s_pix_eol);
  end

  // Count beats inside the chain
  wire                out_xfer = m_beat_valid & m_beat_ready;
  reg  [FLIGHT_W-1:0] flight_reg;
  always @(posedge clk) begin
    if (!live) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, in_xfer} -
          {{(FLIGHT_W - 1) {1'b0}}, out_xfer};
    end
  end

  // Follow one arbitrary beat, keeping only the lanes of its row
  reg     [         1:0] track_state_reg;
  reg     [  BEAT_W-1:0] track_data_reg;
  reg                    track_eol_reg;
  reg                    track_eof_reg;
  reg     [FLIGHT_W-1:0] track_ahead_reg;

  wire    [   DIM_W-1:0] in_lanes = s_beat_eol ? last_lanes : PPB[DIM_W-1:0];
  reg     [  BEAT_W-1:0] in_masked;
  integer                lane;
  always @(*) begin
    for (lane = 0; lane < PPB; lane = lane + 1) begin
      in_masked[lane*PIX_W+:PIX_W] = (lane < in_lanes) ? s_beat_data[lane*PIX_W+:PIX_W] :
          {PIX_W{1'b0}};
    end
  end

  wire track_take = in_xfer & mark & (track_state_reg == TRACK_IDLE);
  wire track_leave = out_xfer & (track_state_reg == TRACK_QUEUED) &
      (track_ahead_reg == {FLIGHT_W{1'b0}});

  always @(posedge clk) begin
    if (!live) begin
      track_state_reg <= TRACK_IDLE;
    end else if (track_take) begin
      track_state_reg <= TRACK_QUEUED;
      track_data_reg  <= in_masked;
      track_eol_reg   <= s_beat_eol;
      track_eof_reg   <= s_beat_eof;
      track_ahead_reg <= flight_reg - {{(FLIGHT_W - 1) {1'b0}}, out_xfer};
    end else if (track_leave) begin
      track_state_reg <= TRACK_DONE;
    end else if (out_xfer && track_state_reg == TRACK_QUEUED) begin
      track_ahead_reg <= track_ahead_reg - 1'b1;
    end
  end

  // Count pixels between the units
  reg  [DIM_W-1:0] mid_col_reg;
  wire             mid_xfer = mid_valid & mid_ready;
  always @(posedge clk) begin
    if (!live) begin
      mid_col_reg <= {DIM_W{1'b0}};
    end else if (mid_xfer) begin
      mid_col_reg <= mid_eol ? {DIM_W{1'b0}} : mid_col_reg + 1'b1;
    end
  end

  // Remember stalled outputs
  reg              out_stall_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg              out_eol_reg;
  reg              out_eof_reg;
  reg              mid_stall_reg;
  reg [ PIX_W-1:0] mid_data_reg;
  reg              mid_eol_reg;
  reg              mid_eof_reg;
  reg              lone_beat_stall_reg;
  reg [BEAT_W-1:0] lone_beat_data_reg;
  reg              lone_beat_eol_reg;
  reg              lone_beat_eof_reg;
  reg              lone_pix_stall_reg;
  reg [ PIX_W-1:0] lone_pix_data_reg;
  reg              lone_pix_eol_reg;
  reg              lone_pix_eof_reg;
  always @(posedge clk) begin
    out_stall_reg       <= live & m_beat_valid & ~m_beat_ready;
    out_data_reg        <= m_beat_data;
    out_eol_reg         <= m_beat_eol;
    out_eof_reg         <= m_beat_eof;
    mid_stall_reg       <= live & mid_valid & ~mid_ready;
    mid_data_reg        <= mid_data;
    mid_eol_reg         <= mid_eol;
    mid_eof_reg         <= mid_eof;
    lone_beat_stall_reg <= live & lone_beat_valid & ~lone_beat_ready;
    lone_beat_data_reg  <= lone_beat_data;
    lone_beat_eol_reg   <= lone_beat_eol;
    lone_beat_eof_reg   <= lone_beat_eof;
    lone_pix_stall_reg  <= live & lone_pix_valid & ~lone_pix_ready;
    lone_pix_data_reg   <= lone_pix_data;
    lone_pix_eol_reg    <= lone_pix_eol;
    lone_pix_eof_reg    <= lone_pix_eof;
  end

  // Check the chain returns every beat, masked, in order
  always @(posedge clk) begin
    if (past_valid_reg && live && track_leave) begin
      a_beat_data : assert (m_beat_data == track_data_reg);
      a_beat_eol : assert (m_beat_eol == track_eol_reg);
      a_beat_eof : assert (m_beat_eof == track_eof_reg);
    end
    if (past_valid_reg && track_state_reg == TRACK_QUEUED) begin
      a_beat_held : assert (track_ahead_reg < flight_reg);
    end
  end

  // Check row ends of the pixels between the units
  always @(posedge clk) begin
    if (past_valid_reg && live && mid_valid) begin
      a_mid_eol : assert (mid_eol == (mid_col_reg == width - 1'b1));
      a_mid_eof : assert (!mid_eof || mid_eol);
    end
  end

  // Check valid is held and the payload stable under backpressure
  always @(posedge clk) begin
    if (past_valid_reg && live) begin
      if (out_stall_reg) begin
        a_out_held : assert (m_beat_valid);
        a_out_stable :
        assert (m_beat_data == out_data_reg && m_beat_eol == out_eol_reg &&
                               m_beat_eof == out_eof_reg);
      end
      if (mid_stall_reg) begin
        a_mid_held : assert (mid_valid);
        a_mid_stable :
        assert (mid_data == mid_data_reg && mid_eol == mid_eol_reg && mid_eof == mid_eof_reg);
      end
      if (lone_beat_stall_reg) begin
        a_pack_held : assert (lone_beat_valid);
        a_pack_stable :
        assert (lone_beat_data == lone_beat_data_reg &&
                                lone_beat_eol == lone_beat_eol_reg &&
                                lone_beat_eof == lone_beat_eof_reg);
      end
      if (lone_pix_stall_reg) begin
        a_unpack_held : assert (lone_pix_valid);
        a_unpack_stable :
        assert (lone_pix_data == lone_pix_data_reg &&
                                  lone_pix_eol == lone_pix_eol_reg &&
                                  lone_pix_eof == lone_pix_eof_reg);
      end
    end
  end

  // Show a padded row end and a frame end leaving the chain
  always @(posedge clk) begin
    if (past_valid_reg && live) begin
      c_padded_eof : cover (track_leave && track_eof_reg && width == 4'd7);
      c_two_in_flight : cover (flight_reg == 2 && width == 4'd5);
    end
  end

endmodule
