// Cache slice

module frb_slice
  import frb_pkg::*;
#(
  parameter int SLICE_ID = 0,
  parameter int SETS = SETS_FULL
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  // Line ops, one channel per source
  input  logic       [NUM_SRC-1:0]              xbar_slc_req_valid,
  output logic       [NUM_SRC-1:0]              slc_xbar_req_ready,
  input  req_flit_t  [NUM_SRC-1:0]              xbar_slc_req_flit,

  // Responses
  output logic                                  slc_xbar_rsp_valid,
  input  logic                                  xbar_slc_rsp_ready,
  output rsp_t                                  slc_xbar_rsp,

  // Fills
  output logic                                  slc_mif_ar_valid,
  input  logic                                  mif_slc_ar_ready,
  output fill_req_t                             slc_mif_ar,
  input  logic                                  mif_slc_r_valid,
  input  fill_beat_t                            mif_slc_r,

  // Write-backs
  output logic                                  slc_mif_aw_valid,
  input  logic                                  mif_slc_aw_ready,
  output wb_req_t                               slc_mif_aw,
  output logic                                  slc_mif_w_valid,
  input  logic                                  mif_slc_w_ready,
  output wb_beat_t                              slc_mif_w,
  input  logic                                  mif_slc_b_valid,
  input  wb_rsp_t                               mif_slc_b,

  // Configuration
  input  logic       [NUM_PARTS-1:0][NUM_WAYS-1:0] regs_slc_way_mask,
  input  part_mode_t [NUM_PARTS-1:0]            regs_slc_part_mode,

  // Reset walk: this slice done, and every slice done
  output logic                                  slc_top_init_done,
  input  logic                                  top_slc_issue_en,

  // Write-back entries in use, for maintenance completion
  output logic       [NUM_WBB-1:0]              slc_mnt_wbb_busy,

  output slice_evt_t                            slc_regs_evt
);

endmodule
