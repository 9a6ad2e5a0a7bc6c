// Beat to pixel unpacking checker

module rtm_unpack_sva #(
    parameter integer PIX_W  = 32,
    parameter integer BEAT_W = 256,
    parameter integer DIM_W  = 12,
    parameter integer TWO    = 0
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire [ DIM_W-1:0] row_pixels,
    input wire              s_beat_valid,
    input wire              s_beat_ready,
    input wire [BEAT_W-1:0] s_beat_data,
    input wire              s_beat_eof,
    input wire              m_pix_valid,
    input wire              m_pix_ready,
    input wire [((TWO != 0) ? 2 : 1)*PIX_W-1:0] m_pix_data,
    input wire              m_pix_two,
    input wire              m_pix_eol,
    input wire              m_pix_eof
);

  localparam integer PPB = BEAT_W / PIX_W;

  wire                 beat_xfer = s_beat_valid & s_beat_ready;
  wire                 pix_xfer = m_pix_valid & m_pix_ready;

  // Keep the beat being sent and the place of the next pixel
  reg     [BEAT_W-1:0] beat;
  reg                  beat_eof;
  reg                  beat_held;
  integer              lane;
  integer              col;
  wire                 row_last = (col == {{(32 - DIM_W) {1'b0}}, row_pixels} - 1);
  wire                 pair = (TWO != 0) && !row_last;
  wire                 xfer_last = row_last || (pair && col == {{(32 - DIM_W) {1'b0}}, row_pixels} - 2);
  wire                 beat_done = pix_xfer && (xfer_last || lane + (pair ? 2 : 1) == PPB);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_held <= 1'b0;
      lane      <= 0;
      col       <= 0;
    end else begin
      if (beat_xfer) begin
        beat      <= s_beat_data;
        beat_eof  <= s_beat_eof;
        beat_held <= 1'b1;
      end else if (beat_done) begin
        beat_held <= 1'b0;
      end
      if (pix_xfer) begin
        lane <= beat_done ? 0 : lane + (pair ? 2 : 1);
        col  <= xfer_last ? 0 : col + (pair ? 2 : 1);
      end
    end
  end

  // Pairs need an even number of pixels a beat
  initial begin
    a_lanes :
    assert (TWO == 0 || (PPB >= 2 && PPB % 2 == 0))
    else $error("rtm_unpack with TWO = 1 needs an even number of pixels a beat, not %0d", PPB);
  end

  // Check pixels leave lane by lane with the row recounted
  a_pix_known :
  assert property (@(posedge clk) disable iff (!rst_n || clear) m_pix_valid |-> beat_held);
  a_beat_whole :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      beat_xfer |-> !beat_held || beat_done);
  a_pix_data :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      pix_xfer |-> m_pix_data[PIX_W-1:0] == beat[lane*PIX_W+:PIX_W]);
  a_pix_eol :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      m_pix_valid |-> m_pix_eol == xfer_last && m_pix_eof == (xfer_last && beat_eof));
  a_pix_two :
  assert property (@(posedge clk) disable iff (!rst_n || clear) m_pix_valid |-> m_pix_two == pair);

  // Keep two pixels a clock while the source and the sink keep up
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      beat_done && s_beat_valid |-> s_beat_ready);

  generate
    if (TWO != 0) begin : g_two
      a_pix_upper :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
          pix_xfer |-> m_pix_data[PIX_W+:PIX_W] ==
          (pair ? beat[(lane+1)*PIX_W+:PIX_W] : {PIX_W{1'b0}}));
    end
  endgenerate

  // Hold the pixel until it is taken
  a_pix_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      m_pix_valid && !m_pix_ready |=> m_pix_valid &&
      $stable(
      {m_pix_two, m_pix_eof, m_pix_eol, m_pix_data}
  ));

endmodule

bind rtm_unpack rtm_unpack_sva #(
    .PIX_W (PIX_W),
    .BEAT_W(BEAT_W),
    .DIM_W (DIM_W),
    .TWO   (TWO)
) u_unpack_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .row_pixels  (row_pixels),
    .s_beat_valid(s_beat_valid),
    .s_beat_ready(s_beat_ready),
    .s_beat_data (s_beat_data),
    .s_beat_eof  (s_beat_eof),
    .m_pix_valid (m_pix_valid),
    .m_pix_ready (m_pix_ready),
    .m_pix_data  (m_pix_data),
    .m_pix_two   (m_pix_two),
    .m_pix_eol   (m_pix_eol),
    .m_pix_eof   (m_pix_eof)
);
