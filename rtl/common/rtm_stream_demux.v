// One-to-two stream steering

module rtm_stream_demux #(
    parameter integer DATA_W = 256
) (
    input  wire              sel,
    input  wire              s_valid,
    output wire              s_ready,
    input  wire [DATA_W-1:0] s_data,
    input  wire              s_eol,
    input  wire              s_eof,
    output wire              m0_valid,
    input  wire              m0_ready,
    output wire [DATA_W-1:0] m0_data,
    output wire              m0_eol,
    output wire              m0_eof,
    output wire              m1_valid,
    input  wire              m1_ready,
    output wire [DATA_W-1:0] m1_data,
    output wire              m1_eol,
    output wire              m1_eof
);

  // Select is a registered pass setting, stable while the pass runs
  assign m0_valid = s_valid & ~sel;
  assign m1_valid = s_valid & sel;
  assign m0_data  = s_data;
  assign m1_data  = s_data;
  assign m0_eol   = s_eol;
  assign m1_eol   = s_eol;
  assign m0_eof   = s_eof;
  assign m1_eof   = s_eof;
  assign s_ready  = sel ? m1_ready : m0_ready;

endmodule
