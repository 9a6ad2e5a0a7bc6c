// Clock, reset, interrupt and queue taps of the testbench

interface rtm_sys_if (
    input logic clk
);
  logic         rst_n;
  logic [  1:0] irq;
  logic [ 63:0] cycle;

  // Descriptor and completion handshakes inside the top level, one per
  // context, context c at [c] and [c*583 +: 583] or [c*288 +: 288]
  logic [   1:0] desc_fire;
  logic [1165:0] desc_data;
  logic [   1:0] cmpl_fire;
  logic [ 575:0] cmpl_data;

  // Pass launches and ends between sequencer and DMA: the datapath start
  // pulse, the channel command strobe, the busy bits of the eleven channels,
  // the copy flag and the context of the running pass
  logic          pass_start;
  logic          ch_cmd_valid;
  logic [  10:0] ch_busy;
  logic          dma_copy;
  logic          run_ctx;

  // Preempted job of each context, as STATUS.PREEMPTED shows it
  logic [   1:0] preempted;
endinterface
