// Memory port protocol checks

module frb_tb_maxi_chk
  import frb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 awvalid,
    input logic                 awready,
    input logic [ MEM_ID_W-1:0] awid,
    input logic [   ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic                 wvalid,
    input logic                 wready,
    input logic [   DATA_W-1:0] wdata,
    input logic [   STRB_W-1:0] wstrb,
    input logic                 wlast,
    input logic                 arvalid,
    input logic                 arready,
    input logic [ MEM_ID_W-1:0] arid,
    input logic [   ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic                 bready,
    input logic                 rready
);

  // Hold requests until taken
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ) && $stable(
      awlen
  ))
  else $error("AW changed before AWREADY");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("W changed before WREADY");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ))
  else $error("AR changed before ARREADY");

  // Keep handshakes known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ))
  else $error("unknown memory handshake signal");

  // Keep requests quiet in reset
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid)
  else $error("memory request valid during reset");

  // Hold RREADY and BREADY high out of reset and low in it
  assert property (@(posedge clk) rst_n |-> rready && bready)
  else $error("memory RREADY or BREADY low out of reset");

  assert property (@(posedge clk) !rst_n |-> !rready && !bready)
  else $error("memory RREADY or BREADY high during reset");

endmodule
