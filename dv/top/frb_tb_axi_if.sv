// AXI5 subordinate port signals

`include "frb_tb_defs.svh"

interface frb_tb_axi_if
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                  awvalid;
  wire logic `FRB_TB_OUT_DELAY awready;
  logic [  AXI_ID_W-1:0] awid;
  logic [    ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awlock;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic [           3:0] awqos;
  logic [AXI_USER_W-1:0] awuser;
  logic [    ATOP_W-1:0] awatop;
  logic                  wvalid;
  wire logic `FRB_TB_OUT_DELAY wready;
  logic [    DATA_W-1:0] wdata;
  logic [    STRB_W-1:0] wstrb;
  logic                  wlast;
  wire logic `FRB_TB_OUT_DELAY bvalid;
  logic                  bready;
  wire logic [  AXI_ID_W-1:0] `FRB_TB_OUT_DELAY bid;
  wire logic [           1:0] `FRB_TB_OUT_DELAY bresp;
  logic                  arvalid;
  wire logic `FRB_TB_OUT_DELAY arready;
  logic [  AXI_ID_W-1:0] arid;
  logic [    ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arlock;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic [           3:0] arqos;
  logic [AXI_USER_W-1:0] aruser;
  wire logic `FRB_TB_OUT_DELAY rvalid;
  logic                  rready;
  wire logic [  AXI_ID_W-1:0] `FRB_TB_OUT_DELAY rid;
  wire logic [    DATA_W-1:0] `FRB_TB_OUT_DELAY rdata;
  wire logic [           1:0] `FRB_TB_OUT_DELAY rresp;
  wire logic `FRB_TB_OUT_DELAY rlast;

endinterface
