// Clock, reset, interrupt and queue taps of the testbench

interface rtm_sys_if (
    input logic clk
);
  logic         rst_n;
  logic [  1:0] irq;
  logic [ 63:0] cycle;

  // Descriptor and completion handshakes inside the top level
  logic         desc_fire;
  logic [582:0] desc_data;
  logic         cmpl_fire;
  logic [223:0] cmpl_data;
endinterface
