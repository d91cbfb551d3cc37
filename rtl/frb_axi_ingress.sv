// AXI5 ingress

module frb_axi_ingress
  import frb_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                         clk,
  input  logic                         rst_n,

  // Held low until every slice has finished its reset walk
  input  logic                         top_ing_ready_en,

  // AXI write address, write data and read address
  input  logic                         axi_ing_aw_valid,
  output logic                         ing_axi_aw_ready,
  input  axi_aw_t                      axi_ing_aw,
  input  logic                         axi_ing_w_valid,
  output logic                         ing_axi_w_ready,
  input  axi_w_t                       axi_ing_w,
  input  logic                         axi_ing_ar_valid,
  output logic                         ing_axi_ar_ready,
  input  axi_ar_t                      axi_ing_ar,

  // Order tracker: read visits
  output logic                         ing_trk_rd_valid,
  input  logic                         trk_ing_rd_ready,
  input  logic [RD_TAG_W-1:0]          trk_ing_rd_slot,
  output rd_visit_t                    ing_trk_rd,

  // Order tracker: write bursts and their visits
  output logic                         ing_trk_wr_valid,
  input  logic                         trk_ing_wr_ready,
  input  logic [WR_TAG_W-1:0]          trk_ing_wr_entry,
  output wr_burst_t                    ing_trk_wr,
  output logic                         ing_trk_wvisit_valid,
  output wr_visit_t                    ing_trk_wvisit,

  // Line ops to the crossbar
  output logic                         ing_xbar_req_valid,
  input  logic                         xbar_ing_req_ready,
  output logic [SLICE_W-1:0]           ing_xbar_req_slice,
  output req_flit_t                    ing_xbar_req_flit,

  input  part_mode_t [NUM_PARTS-1:0]   regs_ing_part_mode
);

endmodule
