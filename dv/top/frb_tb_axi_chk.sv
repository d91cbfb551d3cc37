// Subordinate port protocol checks

module frb_tb_axi_chk
  import frb_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                awready,
    input logic                wready,
    input logic                arready,
    input logic                bvalid,
    input logic                bready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                rvalid,
    input logic                rready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast
);

  // Hold responses until taken
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bid
  ) && $stable(
      bresp
  ))
  else $error("B changed before BREADY");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rid
  ) && $stable(
      rdata
  ) && $stable(
      rresp
  ) && $stable(
      rlast
  ))
  else $error("R changed before RREADY");

  // Keep handshakes known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid}
  ))
  else $error("unknown handshake signal");

  // Keep every handshake output low in reset
  assert property (@(posedge clk) !rst_n |-> !bvalid && !rvalid)
  else $error("response valid during reset");

  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready)
  else $error("ready during reset");

endmodule
