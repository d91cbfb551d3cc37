// Memory interface

module frb_mem_if
  import frb_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,

  // Fills
  input  logic       [NUM_SLICES-1:0]       slc_mif_ar_valid,
  output logic       [NUM_SLICES-1:0]       mif_slc_ar_ready,
  input  fill_req_t  [NUM_SLICES-1:0]       slc_mif_ar,
  output logic       [NUM_SLICES-1:0]       mif_slc_r_valid,
  output fill_beat_t                        mif_slc_r,

  // Write-backs
  input  logic       [NUM_SLICES-1:0]       slc_mif_aw_valid,
  output logic       [NUM_SLICES-1:0]       mif_slc_aw_ready,
  input  wb_req_t    [NUM_SLICES-1:0]       slc_mif_aw,
  input  logic       [NUM_SLICES-1:0]       slc_mif_w_valid,
  output logic       [NUM_SLICES-1:0]       mif_slc_w_ready,
  input  wb_beat_t   [NUM_SLICES-1:0]       slc_mif_w,
  output logic       [NUM_SLICES-1:0]       mif_slc_b_valid,
  output wb_rsp_t                           mif_slc_b,

  // AXI4 manager
  output logic                              mif_axi_aw_valid,
  input  logic                              axi_mif_aw_ready,
  output maxi_a_t                           mif_axi_aw,
  output logic                              mif_axi_w_valid,
  input  logic                              axi_mif_w_ready,
  output axi_w_t                            mif_axi_w,
  input  logic                              axi_mif_b_valid,
  output logic                              mif_axi_b_ready,
  input  maxi_b_t                           axi_mif_b,
  output logic                              mif_axi_ar_valid,
  input  logic                              axi_mif_ar_ready,
  output maxi_a_t                           mif_axi_ar,
  input  logic                              axi_mif_r_valid,
  output logic                              mif_axi_r_ready,
  input  maxi_r_t                           axi_mif_r
);

endmodule
