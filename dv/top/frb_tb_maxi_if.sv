// AXI4 memory port signals

interface frb_tb_maxi_if
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                 awvalid;
  logic                 awready;
  logic [ MEM_ID_W-1:0] awid;
  logic [   ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [          2:0] awsize;
  logic [          1:0] awburst;
  logic [          3:0] awcache;
  logic [          2:0] awprot;
  logic                 wvalid;
  logic                 wready;
  logic [   DATA_W-1:0] wdata;
  logic [   STRB_W-1:0] wstrb;
  logic                 wlast;
  logic                 bvalid;
  logic                 bready;
  logic [ MEM_ID_W-1:0] bid;
  logic [          1:0] bresp;
  logic                 arvalid;
  logic                 arready;
  logic [ MEM_ID_W-1:0] arid;
  logic [   ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [          2:0] arsize;
  logic [          1:0] arburst;
  logic [          3:0] arcache;
  logic [          2:0] arprot;
  logic                 rvalid;
  logic                 rready;
  logic [ MEM_ID_W-1:0] rid;
  logic [   DATA_W-1:0] rdata;
  logic [          1:0] rresp;
  logic                 rlast;

endinterface
