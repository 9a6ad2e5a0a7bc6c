// Pixel to beat stream conversion

module rtm_pack #(
    parameter integer PIX_W  = 32,
    parameter integer BEAT_W = 256
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              s_pix_valid,
    output wire              s_pix_ready,
    input  wire [ PIX_W-1:0] s_pix_data,
    input  wire              s_pix_eol,
    input  wire              s_pix_eof,
    output wire              m_beat_valid,
    input  wire              m_beat_ready,
    output wire [BEAT_W-1:0] m_beat_data,
    output wire              m_beat_eol,
    output wire              m_beat_eof
);

  localparam integer PPB = BEAT_W / PIX_W;
  localparam integer LANE_W = (PPB > 1) ? $clog2(PPB) : 1;

  reg  [BEAT_W-1:0] asm_reg;
  reg  [LANE_W-1:0] lane_reg;
  reg  [BEAT_W-1:0] out_reg;
  reg               out_valid_reg;
  reg               out_eol_reg;
  reg               out_eof_reg;

  wire              lane_last = (lane_reg == PPB[LANE_W-1:0] - 1'b1);
  wire              out_free = ~out_valid_reg | m_beat_ready;
  wire              push = s_pix_valid & s_pix_ready;
  wire              complete = push & (lane_last | s_pix_eol);

  // A pixel that closes a beat waits for the output register
  assign s_pix_ready  = out_free | (~lane_last & ~s_pix_eol);
  assign m_beat_valid = out_valid_reg;
  assign m_beat_data  = out_reg;
  assign m_beat_eol   = out_eol_reg;
  assign m_beat_eof   = out_eof_reg;

  // Place the pixel in its lane, unused lanes stay zero
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      asm_reg  <= {BEAT_W{1'b0}};
      lane_reg <= {LANE_W{1'b0}};
    end else if (push) begin
      if (complete) begin
        asm_reg  <= {BEAT_W{1'b0}};
        lane_reg <= {LANE_W{1'b0}};
      end else begin
        asm_reg[lane_reg*PIX_W+:PIX_W] <= s_pix_data;
        lane_reg <= lane_reg + 1'b1;
      end
    end
  end

  // Hand the finished beat on
  always @(posedge clk) begin
    if (complete) begin
      out_reg <= asm_reg;
      out_reg[lane_reg*PIX_W+:PIX_W] <= s_pix_data;
      out_eol_reg <= s_pix_eol;
      out_eof_reg <= s_pix_eof;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_reg <= 1'b0;
    end else if (complete) begin
      out_valid_reg <= 1'b1;
    end else if (m_beat_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

endmodule
