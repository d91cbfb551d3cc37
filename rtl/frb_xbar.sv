// Crossbar between sources and slices

module frb_xbar
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress units, steered by slice
    input  logic      [NUM_PORTS-1:0]              ing_xbar_req_valid,
    output logic      [NUM_PORTS-1:0]              xbar_ing_req_ready,
    input  logic      [NUM_PORTS-1:0][SLICE_W-1:0] ing_xbar_req_slice,
    input  req_flit_t [NUM_PORTS-1:0]              ing_xbar_req_flit,

    // Stash engine, steered by slice
    input  logic                    stash_xbar_req_valid,
    output logic                    xbar_stash_req_ready,
    input  logic      [SLICE_W-1:0] stash_xbar_req_slice,
    input  req_flit_t               stash_xbar_req_flit,
    input  logic                    stash_xbar_req_hint,
    input  logic      [SLICE_W-1:0] stash_xbar_req_hint_slice,

    // Sketch engine and maintenance walkers, one channel per slice
    input  logic      [NUM_SLICES-1:0] skt_xbar_req_valid,
    output logic      [NUM_SLICES-1:0] xbar_skt_req_ready,
    input  req_flit_t [NUM_SLICES-1:0] skt_xbar_req_flit,
    input  logic      [NUM_SLICES-1:0] mnt_xbar_req_valid,
    output logic      [NUM_SLICES-1:0] xbar_mnt_req_ready,
    input  req_flit_t [NUM_SLICES-1:0] mnt_xbar_req_flit,

    // Slices
    output logic      [NUM_SLICES-1:0][NUM_SRC-1:0] xbar_slc_req_valid,
    input  logic      [NUM_SLICES-1:0][NUM_SRC-1:0] slc_xbar_req_ready,
    output req_flit_t [NUM_SLICES-1:0][NUM_SRC-1:0] xbar_slc_req_flit,
    output logic      [NUM_SLICES-1:0][NUM_SRC-1:0] xbar_slc_req_hint,
    input  logic      [NUM_SLICES-1:0]              slc_xbar_rsp_valid,
    output logic      [NUM_SLICES-1:0]              xbar_slc_rsp_ready,
    input  rsp_t      [NUM_SLICES-1:0]              slc_xbar_rsp,

    // Responses to the order trackers, one slice a cycle each
    output logic [NUM_PORTS-1:0] xbar_ing_rsp_valid,
    output rsp_t [NUM_PORTS-1:0] xbar_ing_rsp,

    // Responses to the engines, every slice at once
    output logic [NUM_SLICES-1:0] xbar_skt_rsp_valid,
    output rsp_t [NUM_SLICES-1:0] xbar_skt_rsp,
    output logic [NUM_SLICES-1:0] xbar_stash_rsp_valid,
    output rsp_t [NUM_SLICES-1:0] xbar_stash_rsp,
    output logic [NUM_SLICES-1:0] xbar_mnt_rsp_valid,
    output rsp_t [NUM_SLICES-1:0] xbar_mnt_rsp
);

  logic [ NUM_PORTS-1:0][NUM_SLICES-1:0] rsp_request;
  logic [ NUM_PORTS-1:0][NUM_SLICES-1:0] rsp_grant;
  logic [NUM_SLICES-1:0]                 rsp_to_engine;

  // Steer requests to their slice
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        xbar_slc_req_valid[slice][port] = ing_xbar_req_valid[port] &&
            (ing_xbar_req_slice[port] == SLICE_W'(slice));
        xbar_slc_req_flit[slice][port] = ing_xbar_req_flit[port];
      end
      xbar_slc_req_valid[slice][SRC_STASH] = stash_xbar_req_valid &&
          (stash_xbar_req_slice == SLICE_W'(slice));
      xbar_slc_req_flit[slice][SRC_STASH] = stash_xbar_req_flit;
      xbar_slc_req_valid[slice][SRC_SKETCH] = skt_xbar_req_valid[slice];
      xbar_slc_req_flit[slice][SRC_SKETCH] = skt_xbar_req_flit[slice];
      xbar_slc_req_valid[slice][SRC_MAINT] = mnt_xbar_req_valid[slice];
      xbar_slc_req_flit[slice][SRC_MAINT] = mnt_xbar_req_flit[slice];
    end
  end

  // Tell each slice which channels will offer a flit next cycle; the stash
  // engine names its next slice, and the other sources' valids serve
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      xbar_slc_req_hint[slice] = xbar_slc_req_valid[slice];
      xbar_slc_req_hint[slice][SRC_STASH] = stash_xbar_req_hint &&
          (stash_xbar_req_hint_slice == SLICE_W'(slice));
    end
  end

  // Return the ready of the addressed slice
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      xbar_ing_req_ready[port] = slc_xbar_req_ready[ing_xbar_req_slice[port]][port];
    end
    xbar_stash_req_ready = slc_xbar_req_ready[stash_xbar_req_slice][SRC_STASH];
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      xbar_skt_req_ready[slice] = slc_xbar_req_ready[slice][SRC_SKETCH];
      xbar_mnt_req_ready[slice] = slc_xbar_req_ready[slice][SRC_MAINT];
    end
  end

  // Sort responses by destination
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        rsp_request[port][slice] = slc_xbar_rsp_valid[slice] &&
            (slc_xbar_rsp[slice].dst == src_e'(port));
      end
      xbar_skt_rsp_valid[slice] = slc_xbar_rsp_valid[slice] &&
          (slc_xbar_rsp[slice].dst == SRC_SKETCH);
      xbar_stash_rsp_valid[slice] = slc_xbar_rsp_valid[slice] &&
          (slc_xbar_rsp[slice].dst == SRC_STASH);
      xbar_mnt_rsp_valid[slice] = slc_xbar_rsp_valid[slice] &&
          (slc_xbar_rsp[slice].dst == SRC_MAINT);
      xbar_skt_rsp[slice] = slc_xbar_rsp[slice];
      xbar_stash_rsp[slice] = slc_xbar_rsp[slice];
      xbar_mnt_rsp[slice] = slc_xbar_rsp[slice];
      rsp_to_engine[slice] = xbar_skt_rsp_valid[slice] || xbar_stash_rsp_valid[slice] ||
          xbar_mnt_rsp_valid[slice];
    end
  end

  // Arbitrate per order tracker, which takes one beat a cycle
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rsp_arb
    frb_rr_arb #(
        .N(NUM_SLICES)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (rsp_request[port]),
        .advance(1'b1),
        .grant  (rsp_grant[port])
    );
  end

  // Drive each tracker from its winner
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      xbar_ing_rsp_valid[port] = |rsp_request[port];
      xbar_ing_rsp[port] = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (rsp_grant[port][slice]) begin
          xbar_ing_rsp[port] = slc_xbar_rsp[slice];
        end
      end
    end
  end

  // Accept engine responses at once, and tracker responses that won
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      xbar_slc_rsp_ready[slice] = rsp_to_engine[slice];
      for (int port = 0; port < NUM_PORTS; port++) begin
        xbar_slc_rsp_ready[slice] |= rsp_grant[port][slice];
      end
    end
  end

endmodule
