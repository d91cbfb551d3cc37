// AXI response order tracker

module frb_order_tracker
  import frb_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  // Read visits from the ingress
  input  logic                 ing_trk_rd_valid,
  output logic                 trk_ing_rd_ready,
  output logic [RD_TAG_W-1:0]  trk_ing_rd_slot,
  input  rd_visit_t            ing_trk_rd,

  // Write bursts and visits from the ingress
  input  logic                 ing_trk_wr_valid,
  output logic                 trk_ing_wr_ready,
  output logic [WR_TAG_W-1:0]  trk_ing_wr_entry,
  input  wr_burst_t            ing_trk_wr,
  input  logic                 ing_trk_wvisit_valid,
  input  wr_visit_t            ing_trk_wvisit,

  // Slice responses, always accepted
  input  logic                 xbar_trk_rsp_valid,
  input  rsp_t                 xbar_trk_rsp,

  // AXI read data and write response
  output logic                 trk_axi_r_valid,
  input  logic                 axi_trk_r_ready,
  output axi_r_t               trk_axi_r,
  output logic                 trk_axi_b_valid,
  input  logic                 axi_trk_b_ready,
  output axi_b_t               trk_axi_b
);

endmodule
