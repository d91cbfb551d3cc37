// Top-level port checks

module frb_top_chk
  import frb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic top_init_done_q,

    // AXI subordinate ports, one bit or word per port
    input logic [NUM_PORTS-1:0]               awready,
    input logic [NUM_PORTS-1:0]               wready,
    input logic [NUM_PORTS-1:0]               arready,
    input logic [NUM_PORTS-1:0]               rvalid,
    input logic [NUM_PORTS-1:0]               rready,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] rid,
    input logic [NUM_PORTS-1:0][  DATA_W-1:0] rdata,
    input logic [NUM_PORTS-1:0][         1:0] rresp,
    input logic [NUM_PORTS-1:0]               rlast,
    input logic [NUM_PORTS-1:0]               bvalid,
    input logic [NUM_PORTS-1:0]               bready,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] bid,
    input logic [NUM_PORTS-1:0][         1:0] bresp,

    // AXI manager port
    input logic                 m_axi_awvalid,
    input logic                 m_axi_awready,
    input logic [ MEM_ID_W-1:0] m_axi_awid,
    input logic [   ADDR_W-1:0] m_axi_awaddr,
    input logic [AXI_LEN_W-1:0] m_axi_awlen,
    input logic [          2:0] m_axi_awsize,
    input logic [          1:0] m_axi_awburst,
    input logic [          3:0] m_axi_awcache,
    input logic [          2:0] m_axi_awprot,
    input logic                 m_axi_wvalid,
    input logic                 m_axi_wready,
    input logic [   DATA_W-1:0] m_axi_wdata,
    input logic [   STRB_W-1:0] m_axi_wstrb,
    input logic                 m_axi_wlast,
    input logic                 m_axi_bready,
    input logic                 m_axi_arvalid,
    input logic                 m_axi_arready,
    input logic [ MEM_ID_W-1:0] m_axi_arid,
    input logic [   ADDR_W-1:0] m_axi_araddr,
    input logic [AXI_LEN_W-1:0] m_axi_arlen,
    input logic [          2:0] m_axi_arsize,
    input logic [          1:0] m_axi_arburst,
    input logic [          3:0] m_axi_arcache,
    input logic [          2:0] m_axi_arprot,
    input logic                 m_axi_rready,

    // Streams and interrupt
    input logic dig_tready,
    input logic stash_tready,
    input logic irq
);

  localparam logic [AXI_LEN_W-1:0] LINE_LEN = AXI_LEN_W'(HALVES - 1);
  localparam logic [2:0] LINE_SIZE = 3'($clog2(STRB_W));
  localparam logic [3:0] LINE_CACHE = 4'b0011;

  logic w_second_q;

  // Track the beat of each write burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_second_q <= 1'b0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      w_second_q <= !w_second_q;
    end
  end

  // Check each subordinate port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_r_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rvalid[p] && !rready[p] |=> rvalid[p] && $stable(
        {rid[p], rdata[p], rresp[p], rlast[p]}
    ))
    else $error("port %0d: R changed before RREADY", p);

    a_b_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      bvalid[p] && !bready[p] |=> bvalid[p] && $stable(
        {bid[p], bresp[p]}
    ))
    else $error("port %0d: B changed before BREADY", p);

    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {awready[p], wready[p], arready[p], rvalid[p], bvalid[p]}
    ))
    else $error("port %0d: unknown handshake output", p);

    a_quiet_before_init :
    assert property (@(posedge clk) disable iff (!rst_n)
      !top_init_done_q |-> !(awready[p] || wready[p] || arready[p] || rvalid[p] || bvalid[p]))
    else $error("port %0d: ready or response before the reset walk ended", p);

    a_quiet_in_reset :
    assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !(awready[p] || wready[p] || arready[p] || rvalid[p] || bvalid[p]))
    else $error("port %0d: ready or response during reset", p);
  end

  // Check the manager port
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ))
  else $error("m_axi: AW changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("m_axi: W changed before WREADY");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ))
  else $error("m_axi: AR changed before ARREADY");

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen == LINE_LEN && m_axi_awsize == LINE_SIZE &&
      m_axi_awburst == BURST_INCR && m_axi_awcache == LINE_CACHE && m_axi_awprot == '0 &&
      m_axi_awaddr[LINE_OFF_W-1:0] == '0)
  else $error("m_axi: AW is not one aligned line");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen == LINE_LEN && m_axi_arsize == LINE_SIZE &&
      m_axi_arburst == BURST_INCR && m_axi_arcache == LINE_CACHE && m_axi_arprot == '0 &&
      m_axi_araddr[LINE_OFF_W-1:0] == '0)
  else $error("m_axi: AR is not one aligned line");

  a_w_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wstrb == '1 && m_axi_wlast == w_second_q)
  else $error("m_axi: W beat without full strobes or with a wrong WLAST");

  a_m_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready}
  ))
  else $error("m_axi: unknown handshake output");

  a_m_quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !top_init_done_q |-> !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid))
  else $error("m_axi: request before the reset walk ended");

  a_m_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid))
  else $error("m_axi: request during reset");

  // Check the streams and the interrupt
  a_streams_quiet_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !top_init_done_q |-> !(dig_tready || stash_tready))
  else $error("stream ready before the reset walk ended");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq unknown");

  // cover points

  localparam int NUM_IDS = 1 << AXI_ID_W;

  logic [NUM_PORTS-1:0][NUM_IDS-1:0] r_okay_q;
  logic [NUM_PORTS-1:0][NUM_IDS-1:0] r_error_q;
  logic [NUM_PORTS-1:0]              r_fire;
  logic [NUM_PORTS-1:0]              r_error;
  logic [NUM_PORTS-1:0]              r_mixed;

  // Collect the responses of each open read burst per port and ID
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      r_fire[port]  = rvalid[port] && rready[port];
      r_error[port] = rresp[port][1];
      r_mixed[port] = r_fire[port] && rlast[port] &&
          (r_okay_q[port][rid[port]] || !r_error[port]) &&
          (r_error_q[port][rid[port]] || r_error[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_okay_q  <= '0;
      r_error_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (r_fire[port]) begin
          r_okay_q[port][rid[port]]  <= !rlast[port] && (r_okay_q[port][rid[port]] || !r_error[port]);
          r_error_q[port][rid[port]] <= !rlast[port] && (r_error_q[port][rid[port]] || r_error[port]);
        end
      end
    end
  end

  c_read_burst_mixed_resp :
  cover property (@(posedge clk) disable iff (!rst_n) r_mixed != '0);

endmodule

bind frb_top frb_top_chk u_frb_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .top_init_done_q(top_init_done_q),
    .awready        ({s1_axi_awready, s0_axi_awready}),
    .wready         ({s1_axi_wready, s0_axi_wready}),
    .arready        ({s1_axi_arready, s0_axi_arready}),
    .rvalid         ({s1_axi_rvalid, s0_axi_rvalid}),
    .rready         ({s1_axi_rready, s0_axi_rready}),
    .rid            ({s1_axi_rid, s0_axi_rid}),
    .rdata          ({s1_axi_rdata, s0_axi_rdata}),
    .rresp          ({s1_axi_rresp, s0_axi_rresp}),
    .rlast          ({s1_axi_rlast, s0_axi_rlast}),
    .bvalid         ({s1_axi_bvalid, s0_axi_bvalid}),
    .bready         ({s1_axi_bready, s0_axi_bready}),
    .bid            ({s1_axi_bid, s0_axi_bid}),
    .bresp          ({s1_axi_bresp, s0_axi_bresp}),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rready   (m_axi_rready),
    .dig_tready     (dig_tready),
    .stash_tready   (stash_tready),
    .irq            (irq)
);
