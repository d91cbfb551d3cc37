// Crossbar between sources and slices

module frb_xbar
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sources
    input  logic      [NUM_SRC-1:0]              src_xbar_req_valid,
    output logic      [NUM_SRC-1:0]              xbar_src_req_ready,
    input  logic      [NUM_SRC-1:0][SLICE_W-1:0] src_xbar_req_slice,
    input  req_flit_t [NUM_SRC-1:0]              src_xbar_req_flit,

    // Slices
    output logic      [NUM_SLICES-1:0][NUM_SRC-1:0] xbar_slc_req_valid,
    input  logic      [NUM_SLICES-1:0][NUM_SRC-1:0] slc_xbar_req_ready,
    output req_flit_t [NUM_SLICES-1:0][NUM_SRC-1:0] xbar_slc_req_flit,
    input  logic      [NUM_SLICES-1:0]              slc_xbar_rsp_valid,
    output logic      [NUM_SLICES-1:0]              xbar_slc_rsp_ready,
    input  rsp_t      [NUM_SLICES-1:0]              slc_xbar_rsp,

    // Responses to sources, always accepted
    output logic [NUM_SRC-1:0] xbar_src_rsp_valid,
    output rsp_t [NUM_SRC-1:0] xbar_src_rsp
);

  logic [NUM_SRC-1:0][NUM_SLICES-1:0] rsp_request;
  logic [NUM_SRC-1:0][NUM_SLICES-1:0] rsp_grant;
  logic [NUM_SLICES-1:0][NUM_SRC-1:0] rsp_grant_by_slice;

  // Steer requests to their slice
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        xbar_slc_req_valid[slice][src] = src_xbar_req_valid[src] &&
            (src_xbar_req_slice[src] == SLICE_W'(slice));
        xbar_slc_req_flit[slice][src] = src_xbar_req_flit[src];
      end
    end
  end

  // Return the ready of the addressed slice
  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      xbar_src_req_ready[src] = slc_xbar_req_ready[src_xbar_req_slice[src]][src];
    end
  end

  // Sort responses by destination
  always_comb begin
    for (int dst = 0; dst < NUM_SRC; dst++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        rsp_request[dst][slice] = slc_xbar_rsp_valid[slice] &&
            (slc_xbar_rsp[slice].dst == src_e'(dst));
      end
    end
  end

  // Arbitrate per destination
  for (genvar dst = 0; dst < NUM_SRC; dst++) begin : g_rsp_arb
    frb_rr_arb #(
        .N(NUM_SLICES)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (rsp_request[dst]),
        .advance(1'b1),
        .grant  (rsp_grant[dst])
    );
  end

  // Drive each destination from its winner
  always_comb begin
    for (int dst = 0; dst < NUM_SRC; dst++) begin
      xbar_src_rsp_valid[dst] = |rsp_request[dst];
      xbar_src_rsp[dst] = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (rsp_grant[dst][slice]) begin
          xbar_src_rsp[dst] = slc_xbar_rsp[slice];
        end
      end
    end
  end

  // Accept the winning slice of every destination
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int dst = 0; dst < NUM_SRC; dst++) begin
        rsp_grant_by_slice[slice][dst] = rsp_grant[dst][slice];
      end
      xbar_slc_rsp_ready[slice] = |rsp_grant_by_slice[slice];
    end
  end

endmodule
