// Write-back buffer

module frb_wbb
  import frb_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  // Entry allocation in T2
  input  logic                  tp_wbb_alloc_valid,
  input  logic [LA_W-1:0]       tp_wbb_alloc_la,
  output logic                  wbb_tp_has_free,
  output logic [WBB_W-1:0]      wbb_tp_alloc_id,
  output logic                  wbb_tp_freed,

  // Line data from the data array
  input  logic                  da_wbb_line_valid,
  output logic                  wbb_da_line_ready,
  input  logic [WBB_W-1:0]      da_wbb_line_id,
  input  logic [LINE_W-1:0]     da_wbb_line_data,

  // MSHR read check: an entry holds this line
  input  logic [LA_W-1:0]       mshr_wbb_lookup_la,
  output logic                  wbb_mshr_lookup_hit,

  // Memory
  output logic                  wbb_mif_aw_valid,
  input  logic                  mif_wbb_aw_ready,
  output wb_req_t               wbb_mif_aw,
  output logic                  wbb_mif_w_valid,
  input  logic                  mif_wbb_w_ready,
  output wb_beat_t              wbb_mif_w,
  input  logic                  mif_wbb_b_valid,
  input  wb_rsp_t               mif_wbb_b,

  // Entries in use
  output logic [NUM_WBB-1:0]    wbb_busy,

  output logic                  wbb_evt_wb,
  output logic                  wbb_evt_wb_err
);

endmodule
