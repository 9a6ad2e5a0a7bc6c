// Pixel to beat packing checker

module rtm_pack_sva #(
    parameter integer PIX_W  = 32,
    parameter integer BEAT_W = 256
) (
    input wire              clk,
    input wire              rst_n,
    input wire              clear,
    input wire              s_pix_valid,
    input wire              s_pix_ready,
    input wire [ PIX_W-1:0] s_pix_data,
    input wire              s_pix_eol,
    input wire              s_pix_eof,
    input wire              m_beat_valid,
    input wire              m_beat_ready,
    input wire [BEAT_W-1:0] m_beat_data,
    input wire              m_beat_eol,
    input wire              m_beat_eof
);

  localparam integer PPB = BEAT_W / PIX_W;
  localparam integer QUEUE_D = 4;

  wire                 pix_xfer = s_pix_valid & s_pix_ready;
  wire                 beat_xfer = m_beat_valid & m_beat_ready;

  // Assemble the expected beats, lanes past the row end stay zero
  reg     [BEAT_W-1:0] asm_beat;
  reg     [BEAT_W-1:0] fill_beat;
  reg     [BEAT_W+1:0] queue                                               [0:QUEUE_D-1];
  integer              lane;
  integer              head;
  integer              held;
  wire                 closes = pix_xfer && (s_pix_eol || lane == PPB - 1);

  always @(*) begin
    fill_beat = asm_beat;
    fill_beat[lane*PIX_W+:PIX_W] = s_pix_data;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      asm_beat <= {BEAT_W{1'b0}};
      lane     <= 0;
      head     <= 0;
      held     <= 0;
    end else begin
      if (closes) begin
        queue[(head+held)%QUEUE_D] <= {s_pix_eof, s_pix_eol, fill_beat};
        asm_beat <= {BEAT_W{1'b0}};
        lane <= 0;
      end else if (pix_xfer) begin
        asm_beat <= fill_beat;
        lane <= lane + 1;
      end
      if (beat_xfer) begin
        head <= (head + 1) % QUEUE_D;
      end
      held <= held + (closes ? 1 : 0) - (beat_xfer ? 1 : 0);
    end
  end

  // Check beats carry the pixels in order with their row flags
  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n || clear) m_beat_valid |-> held > 0);
  a_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      beat_xfer |-> {m_beat_eof, m_beat_eol, m_beat_data} == queue[head]);
  a_beats_pending :
  assert property (@(posedge clk) disable iff (!rst_n || clear) held <= 1);

  // Hold the beat until it is taken
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      m_beat_valid && !m_beat_ready |=> m_beat_valid &&
      $stable(
      {m_beat_eof, m_beat_eol, m_beat_data}
  ));

endmodule

bind rtm_pack rtm_pack_sva #(
    .PIX_W (PIX_W),
    .BEAT_W(BEAT_W)
) u_pack_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .s_pix_valid (s_pix_valid),
    .s_pix_ready (s_pix_ready),
    .s_pix_data  (s_pix_data),
    .s_pix_eol   (s_pix_eol),
    .s_pix_eof   (s_pix_eof),
    .m_beat_valid(m_beat_valid),
    .m_beat_ready(m_beat_ready),
    .m_beat_data (m_beat_data),
    .m_beat_eol  (m_beat_eol),
    .m_beat_eof  (m_beat_eof)
);
