// Slice data array and data stage

module frb_data_array
  import frb_pkg::*;
#(
  parameter int SETS = SETS_FULL
) (
  input  logic                     clk,
  input  logic                     rst_n,

  // Ops leaving T2
  input  logic                     tp_da_op_valid,
  output logic                     da_tp_op_ready,
  input  dop_t                     tp_da_op,

  // Fill beats, written ahead of every other access
  input  logic                     mshr_da_fill_valid,
  input  fill_wr_t                 mshr_da_fill,

  // Write data and strobes from the op pool, one cycle after the read
  output logic                     da_pool_wd_rd_en,
  output logic [POOL_W-1:0]        da_pool_wd_rd_idx,
  input  logic [LINE_W-1:0]        pool_da_wd_data,
  input  logic [LINE_STRB_W-1:0]   pool_da_wd_strb,

  // Lines to the write-back buffer
  output logic                     da_wbb_line_valid,
  input  logic                     wbb_da_line_ready,
  output logic [WBB_W-1:0]         da_wbb_line_id,
  output logic [LINE_W-1:0]        da_wbb_line_data,

  // Victim read out, so the MSHR may send its read
  output logic                     da_mshr_victim_valid,
  output logic [MSHR_W-1:0]        da_mshr_victim_id,

  // Op finished with its pool entry
  output logic                     da_pool_done_valid,
  output logic [POOL_W-1:0]        da_pool_done_idx,

  // Responses
  output logic                     da_slc_rsp_valid,
  input  logic                     slc_da_rsp_ready,
  output rsp_t                     da_slc_rsp
);

endmodule
