// Two-to-one stream selector

module rtm_stream_mux #(
    parameter integer DATA_W = 64
) (
    input  wire              sel,
    input  wire              s0_valid,
    output wire              s0_ready,
    input  wire [DATA_W-1:0] s0_data,
    input  wire              s0_eol,
    input  wire              s0_eof,
    input  wire              s1_valid,
    output wire              s1_ready,
    input  wire [DATA_W-1:0] s1_data,
    input  wire              s1_eol,
    input  wire              s1_eof,
    output wire              m_valid,
    input  wire              m_ready,
    output wire [DATA_W-1:0] m_data,
    output wire              m_eol,
    output wire              m_eof
);

  // Select is a registered pass setting, stable while the pass runs
  assign m_valid  = sel ? s1_valid : s0_valid;
  assign m_data   = sel ? s1_data : s0_data;
  assign m_eol    = sel ? s1_eol : s0_eol;
  assign m_eof    = sel ? s1_eof : s0_eof;
  assign s0_ready = m_ready & ~sel;
  assign s1_ready = m_ready & sel;

endmodule
