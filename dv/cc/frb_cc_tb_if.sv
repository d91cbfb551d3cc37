// Congestion-control engine port signals

interface frb_cc_tb_if
  import frb_cc_pkg::*;
(
    input logic clk
);

  logic            rst_n;

  logic            db_tvalid;
  logic            db_tready;
  logic [DB_W-1:0] db_tdata;

  logic            fb_tvalid;
  logic            fb_tready;
  logic [FB_W-1:0] fb_tdata;

  logic            gr_tvalid;
  logic            gr_tready;
  logic [GR_W-1:0] gr_tdata;

  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [    11:0] paddr;
  logic [    31:0] pwdata;
  logic [     3:0] pstrb;
  logic [     2:0] pprot;
  logic [    31:0] prdata;
  logic            pready;
  logic            pslverr;
  logic            irq;

endinterface
