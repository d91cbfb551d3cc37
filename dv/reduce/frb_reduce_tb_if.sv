// Reduction engine port signals

interface frb_reduce_tb_if
  import frb_reduce_pkg::*;
(
    input logic clk
);

  logic              rst_n;

  logic              in_tvalid;
  logic              in_tready;
  logic [DATA_W-1:0] in_tdata;
  logic              in_tlast;
  logic              in_tuser;

  logic              out_tvalid;
  logic              out_tready;
  logic [DATA_W-1:0] out_tdata;
  logic              out_tlast;

  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [      11:0] paddr;
  logic [      31:0] pwdata;
  logic [       3:0] pstrb;
  logic [       2:0] pprot;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;

endinterface
