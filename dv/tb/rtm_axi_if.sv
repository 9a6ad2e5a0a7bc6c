// AXI4 bus of the testbench

interface rtm_axi_if (
    input logic clk
);
  // Write address
  logic [  4:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         awvalid;
  logic         awready;

  // Write data
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;

  // Write response
  logic [  4:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;

  // Read address
  logic [  4:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;
  logic         arvalid;
  logic         arready;

  // Read data
  logic [  4:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface
