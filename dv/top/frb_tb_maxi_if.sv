// AXI4 memory port signals

`include "frb_tb_defs.svh"

interface frb_tb_maxi_if
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  wire logic `FRB_TB_OUT_DELAY awvalid;
  logic                 awready;
  wire logic [ MEM_ID_W-1:0] `FRB_TB_OUT_DELAY awid;
  wire logic [   ADDR_W-1:0] `FRB_TB_OUT_DELAY awaddr;
  wire logic [AXI_LEN_W-1:0] `FRB_TB_OUT_DELAY awlen;
  wire logic [          2:0] `FRB_TB_OUT_DELAY awsize;
  wire logic [          1:0] `FRB_TB_OUT_DELAY awburst;
  wire logic [          3:0] `FRB_TB_OUT_DELAY awcache;
  wire logic [          2:0] `FRB_TB_OUT_DELAY awprot;
  wire logic `FRB_TB_OUT_DELAY wvalid;
  logic                 wready;
  wire logic [   DATA_W-1:0] `FRB_TB_OUT_DELAY wdata;
  wire logic [   STRB_W-1:0] `FRB_TB_OUT_DELAY wstrb;
  wire logic `FRB_TB_OUT_DELAY wlast;
  logic                 bvalid;
  wire logic `FRB_TB_OUT_DELAY bready;
  logic [ MEM_ID_W-1:0] bid;
  logic [          1:0] bresp;
  wire logic `FRB_TB_OUT_DELAY arvalid;
  logic                 arready;
  wire logic [ MEM_ID_W-1:0] `FRB_TB_OUT_DELAY arid;
  wire logic [   ADDR_W-1:0] `FRB_TB_OUT_DELAY araddr;
  wire logic [AXI_LEN_W-1:0] `FRB_TB_OUT_DELAY arlen;
  wire logic [          2:0] `FRB_TB_OUT_DELAY arsize;
  wire logic [          1:0] `FRB_TB_OUT_DELAY arburst;
  wire logic [          3:0] `FRB_TB_OUT_DELAY arcache;
  wire logic [          2:0] `FRB_TB_OUT_DELAY arprot;
  logic                 rvalid;
  wire logic `FRB_TB_OUT_DELAY rready;
  logic [ MEM_ID_W-1:0] rid;
  logic [   DATA_W-1:0] rdata;
  logic [          1:0] rresp;
  logic                 rlast;

endinterface
