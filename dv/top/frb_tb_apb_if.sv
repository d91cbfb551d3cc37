// APB4 and stream port signals

`include "frb_tb_defs.svh"

interface frb_tb_apb_if
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  wire logic `FRB_TB_OUT_DELAY pready;
  wire logic [APB_DATA_W-1:0] `FRB_TB_OUT_DELAY prdata;
  wire logic `FRB_TB_OUT_DELAY pslverr;
  wire logic `FRB_TB_OUT_DELAY irq;

  logic                  dig_tvalid;
  wire logic `FRB_TB_OUT_DELAY dig_tready;
  logic [     DIG_W-1:0] dig_tdata;
  logic                  stash_tvalid;
  wire logic `FRB_TB_OUT_DELAY stash_tready;
  logic [    DATA_W-1:0] stash_tdata;
  logic                  stash_tlast;

endinterface
