// APB4 and stream port signals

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
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  logic                  irq;

  logic                  dig_tvalid;
  logic                  dig_tready;
  logic [     DIG_W-1:0] dig_tdata;
  logic                  stash_tvalid;
  logic                  stash_tready;
  logic [    DATA_W-1:0] stash_tdata;
  logic                  stash_tlast;

endinterface
