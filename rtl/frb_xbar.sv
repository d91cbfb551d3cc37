// Crossbar between sources and slices

module frb_xbar
  import frb_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  // Sources
  input  logic      [NUM_SRC-1:0]                src_xbar_req_valid,
  output logic      [NUM_SRC-1:0]                xbar_src_req_ready,
  input  logic      [NUM_SRC-1:0][SLICE_W-1:0]   src_xbar_req_slice,
  input  req_flit_t [NUM_SRC-1:0]                src_xbar_req_flit,

  // Slices
  output logic      [NUM_SLICES-1:0][NUM_SRC-1:0] xbar_slc_req_valid,
  input  logic      [NUM_SLICES-1:0][NUM_SRC-1:0] slc_xbar_req_ready,
  output req_flit_t [NUM_SLICES-1:0][NUM_SRC-1:0] xbar_slc_req_flit,
  input  logic      [NUM_SLICES-1:0]             slc_xbar_rsp_valid,
  output logic      [NUM_SLICES-1:0]             xbar_slc_rsp_ready,
  input  rsp_t      [NUM_SLICES-1:0]             slc_xbar_rsp,

  // Responses to sources, always accepted
  output logic      [NUM_SRC-1:0]                xbar_src_rsp_valid,
  output rsp_t      [NUM_SRC-1:0]                xbar_src_rsp
);

endmodule
