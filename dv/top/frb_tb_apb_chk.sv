// APB, interrupt and stream reset checks

module frb_tb_apb_chk (
    input logic clk,
    input logic rst_n,
    input logic pready,
    input logic irq,
    input logic dig_tready,
    input logic stash_tready
);

  // Keep outputs low in reset
  assert property (@(posedge clk) !rst_n |-> !pready && !irq && !dig_tready && !stash_tready)
  else $error("APB, interrupt or stream output high during reset");

  // Keep them known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, irq, dig_tready, stash_tready}
  ))
  else $error("unknown APB, interrupt or stream output");

endmodule
